`timescale 1ns / 1ps

module hrl_gls_tb;

`ifdef HRL_BUILD_S
  localparam integer OUT_W = 32;
`else
  localparam integer OUT_W = 64;
`endif
  localparam integer MAX_ITEMS = 65536;
  localparam integer MAX_BEATS = 65536;
  localparam integer RESET_CYCLES = 4;
  localparam integer QUIESCE_CYCLES = 200;
  localparam integer WATCHDOG_CYCLES = 20000;
  localparam integer UNKNOWN_LINES = 200;
  localparam [11:0] REG_LAST = 12'h034;

  // inputs change well inside the input delay budget and outputs are sampled once settled
  localparam realtime CLOCK_PERIOD = 2.083;
  localparam realtime DRIVE_DELAY = 0.1;
  localparam realtime SAMPLE_LEAD = 0.05;

  localparam [2:0] ITEM_BEAT = 3'd0;
  localparam [2:0] ITEM_WRITE = 3'd1;
  localparam [2:0] ITEM_QUIESCE = 3'd2;
  localparam [2:0] ITEM_READ = 3'd3;
  localparam [2:0] ITEM_ERROR = 3'd4;

  // dut ports
  reg              clk;
  reg              rst_n;
  reg  [     63:0] s_axis_tdata;
  reg              s_axis_tvalid;
  wire             s_axis_tready;
  reg              s_axis_tlast;
  wire [OUT_W-1:0] m_axis_tdata;
  wire             m_axis_tvalid;
  reg              m_axis_tready;
  wire             m_axis_tlast;
  reg              psel;
  reg              penable;
  reg              pwrite;
  reg  [     11:0] paddr;
  reg  [     31:0] pwdata;
  reg  [      3:0] pstrb;
  reg  [      2:0] pprot;
  wire [     31:0] prdata;
  wire             pready;
  wire             pslverr;

  hrl_top dut (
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

  // case contents
  reg     [      2:0] item_kind          [0:MAX_ITEMS-1];
  reg     [     63:0] item_data          [0:MAX_ITEMS-1];
  reg                 item_last          [0:MAX_ITEMS-1];
  reg     [     11:0] item_addr          [0:MAX_ITEMS-1];
  reg     [     31:0] item_value         [0:MAX_ITEMS-1];
  reg     [     31:0] item_mask          [0:MAX_ITEMS-1];
  reg     [      3:0] item_strb          [0:MAX_ITEMS-1];
  integer             item_line          [0:MAX_ITEMS-1];
  reg     [OUT_W-1:0] expected_data      [0:MAX_BEATS-1];
  reg                 expected_last      [0:MAX_BEATS-1];
  integer             item_count = 0;
  integer             beat_count = 0;

  reg     [   1023:0] case_dir;
  integer             cycle = 0;
  integer             last_activity = 0;
  integer             in_frames = 0;
  integer             out_frames = 0;
  integer             out_index = 0;
  reg                 checking = 1'b0;
  reg                 finished = 1'b0;
  integer             unknown_cycles = 0;
  integer             unknown_lines = 0;
  reg                 data_wrong;
  reg                 last_wrong;

  // port values just before a rising edge
  reg                 seen_s_ready;
  reg                 seen_m_valid;
  reg     [OUT_W-1:0] seen_m_data;
  reg                 seen_m_last;
  reg                 seen_pready;
  reg     [     31:0] seen_prdata;
  reg                 seen_pslverr;

  task fail(input string reason);
    begin
      $display("FAIL gls: %0s (cycle %0d)", reason, cycle);
      $finish;
    end
  endtask

  // stimulus file
  task read_stim(input [1023:0] path);
    integer fd;
    integer line_number;
    integer fields;
    reg [8*256-1:0] text;
    reg [7:0] kind;
    reg [63:0] data;
    reg [31:0] last;
    reg [31:0] addr;
    reg [31:0] value;
    reg [31:0] mask;
    reg [31:0] strb;
    begin
      fd = $fopen(path, "r");
      if (fd == 0) fail("cannot open stim.txt");
      line_number = 0;
      while (!$feof(
          fd
      )) begin
        text = 0;
        if ($fgets(text, fd) != 0) begin
          line_number = line_number + 1;
          // the line is right-aligned in text, so its first character is the highest nonzero byte
          kind = 8'd0;
          begin : first_char
            integer position;
            for (position = 255; position >= 0; position = position - 1) begin
              if (kind == 8'd0 && text[position*8+:8] != 8'd0) kind = text[position*8+:8];
            end
          end
          if (item_count >= MAX_ITEMS) fail("too many stimulus items");
          item_line[item_count] = line_number;
          case (kind)
            "D": begin
              fields = $sscanf(text, "D %h %d", data, last);
              if (fields != 2) fail("unparsed D line in stim.txt");
              item_kind[item_count] = ITEM_BEAT;
              item_data[item_count] = data;
              item_last[item_count] = last[0];
              item_count = item_count + 1;
            end
            "W": begin
              fields = $sscanf(text, "W %h %h %h", addr, value, strb);
              if (fields != 3) fail("unparsed W line in stim.txt");
              item_kind[item_count] = ITEM_WRITE;
              item_addr[item_count] = addr[11:0];
              item_value[item_count] = value;
              item_strb[item_count] = strb[3:0];
              item_count = item_count + 1;
            end
            "Q": begin
              item_kind[item_count] = ITEM_QUIESCE;
              item_count = item_count + 1;
            end
            "R": begin
              fields = $sscanf(text, "R %h %h %h", addr, value, mask);
              if (fields != 3) fail("unparsed R line in stim.txt");
              item_kind[item_count] = ITEM_READ;
              item_addr[item_count] = addr[11:0];
              item_value[item_count] = value;
              item_mask[item_count] = mask;
              item_count = item_count + 1;
            end
            "E": begin
              fields = $sscanf(text, "E %h", addr);
              if (fields != 1) fail("unparsed E line in stim.txt");
              item_kind[item_count] = ITEM_ERROR;
              item_addr[item_count] = addr[11:0];
              item_count = item_count + 1;
            end
            "#", "\n", 8'd0: ;
            default: fail("stim.txt has an item this test does not run");
          endcase
        end
      end
      $fclose(fd);
    end
  endtask

  // expected output file, one epoch only
  task read_expected(input [1023:0] path);
    integer fd;
    integer fields;
    reg [8*256-1:0] text;
    reg [7:0] kind;
    reg [63:0] data;
    reg [31:0] last;
    begin
      fd = $fopen(path, "r");
      if (fd == 0) fail("cannot open expected.txt");
      while (!$feof(
          fd
      )) begin
        text = 0;
        if ($fgets(text, fd) != 0) begin
          kind = 8'd0;
          begin : first_char
            integer position;
            for (position = 255; position >= 0; position = position - 1) begin
              if (kind == 8'd0 && text[position*8+:8] != 8'd0) kind = text[position*8+:8];
            end
          end
          case (kind)
            "B": begin
              fields = $sscanf(text, "B %h %d", data, last);
              if (fields != 2) fail("unparsed B line in expected.txt");
              if (beat_count >= MAX_BEATS) fail("too many expected beats");
              expected_data[beat_count] = data[OUT_W-1:0];
              expected_last[beat_count] = last[0];
              beat_count = beat_count + 1;
            end
            "#", "\n", 8'd0: ;
            default: fail("expected.txt has more than one epoch");
          endcase
        end
      end
      $fclose(fd);
    end
  endtask

  // clock
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // unknown outputs
  function [63:0] unknown_bits(input [63:0] value);
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        unknown_bits[bit_index] = value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1;
      end
    end
  endfunction

  // Unknown bits are listed with their cycle and the run goes on, so that one run shows them all.
  // The test fails at the end.
  task note_unknown(input [8*16-1:0] name, input [63:0] bits);
    begin
      if (unknown_lines < UNKNOWN_LINES)
        $display("unknown %0s bits %h cycle %0d beat %0d", name, bits, cycle, out_index);
      unknown_lines = unknown_lines + 1;
    end
  endtask

  task check_known;
    reg [63:0] stream_bits;
    reg [63:0] data_bits;
    reg [63:0] apb_bits;
    reg [63:0] read_bits;
    begin
      stream_bits = unknown_bits({61'd0, s_axis_tready, m_axis_tvalid,
                                  m_axis_tvalid === 1'b1 ? m_axis_tlast : 1'b0});
      apb_bits = unknown_bits({62'd0, pready, pslverr});
      data_bits = m_axis_tvalid === 1'b1 ? unknown_bits(m_axis_tdata) : 64'd0;
      read_bits = psel && penable && !pwrite && pready === 1'b1 ? unknown_bits(prdata) : 64'd0;
      if (stream_bits[2]) note_unknown("s_axis_tready", 64'd1);
      if (stream_bits[1]) note_unknown("m_axis_tvalid", 64'd1);
      if (stream_bits[0]) note_unknown("m_axis_tlast", 64'd1);
      if (apb_bits[1]) note_unknown("pready", 64'd1);
      if (apb_bits[0]) note_unknown("pslverr", 64'd1);
      if (data_bits != 64'd0) note_unknown("m_axis_tdata", data_bits);
      if (read_bits != 64'd0) note_unknown("prdata", read_bits);
      if ((stream_bits | apb_bits | data_bits | read_bits) != 64'd0)
        unknown_cycles = unknown_cycles + 1;
    end
  endtask

  // sample and check just before each rising edge
  always @(posedge clk) begin
    #(CLOCK_PERIOD - SAMPLE_LEAD);
    seen_s_ready = s_axis_tready;
    seen_m_valid = m_axis_tvalid;
    seen_m_data  = m_axis_tdata;
    seen_m_last  = m_axis_tlast;
    seen_pready  = pready;
    seen_prdata  = prdata;
    seen_pslverr = pslverr;
    if (checking || rst_n === 1'b0) check_known;

    // no port offers or accepts a transfer in reset
    if (rst_n === 1'b0 && {s_axis_tready, m_axis_tvalid, pready} !== 3'b000)
      fail($sformatf(
           "tready, tvalid and pready in reset: %b", {s_axis_tready, m_axis_tvalid, pready}));
  end

  // output monitor and backpressure
  always @(posedge clk) begin
    cycle = cycle + 1;
    #(DRIVE_DELAY);
    if (checking && seen_m_valid !== 1'b0 && seen_m_valid !== 1'b1)
      fail($sformatf("m_axis_tvalid unknown at beat %0d", out_index));
    if (checking && seen_m_valid && m_axis_tready) begin
      last_activity = cycle;
      if (out_index >= beat_count)
        fail($sformatf("unexpected beat %0d: %h last %b", out_index, seen_m_data, seen_m_last));
      data_wrong = seen_m_data !== expected_data[out_index];
      last_wrong = seen_m_last !== expected_last[out_index];
      if (data_wrong || last_wrong)
        fail($sformatf(
             "beat %0d: expected %h last %b, seen %h last %b",
             out_index,
             expected_data[out_index],
             expected_last[out_index],
             seen_m_data,
             seen_m_last
             ));
      out_index = out_index + 1;
      if (seen_m_last) out_frames = out_frames + 1;
    end
    m_axis_tready = ($random % 4) != 0;
    if (checking && !finished && cycle - last_activity > WATCHDOG_CYCLES)
      fail($sformatf(
           "no transfer for %0d cycles, beat %0d of %0d", WATCHDOG_CYCLES, out_index, beat_count));
  end

  task next_cycle;
    begin
      @(posedge clk);
      #(DRIVE_DELAY);
    end
  endtask

  // apb access, checked against the case
  task apb_access(input integer index);
    reg write;
    begin
      write = item_kind[index] == ITEM_WRITE;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = item_addr[index];
      pwdata = write ? item_value[index] : 32'h0;
      pstrb = write ? item_strb[index] : 4'h0;
      next_cycle;
      penable = 1'b1;
      next_cycle;
      while (seen_pready !== 1'b1) begin
        if (seen_pready !== 1'b0)
          fail($sformatf("stim line %0d: pready unknown", item_line[index]));
        next_cycle;
      end
      last_activity = cycle;
      case (item_kind[index])
        ITEM_WRITE:
        if (seen_pslverr !== (item_addr[index][11:2] > REG_LAST[11:2]))
          fail(
              $sformatf(
              "stim line %0d: write %h pslverr %b", item_line[index], item_addr[index], seen_pslverr
              ));
        ITEM_READ:
        if (seen_pslverr !== 1'b0 || (seen_prdata & item_mask[index]) !== item_value[index])
          fail($sformatf(
               "stim line %0d: read %h expected %h mask %h, seen %h pslverr %b",
               item_line[index],
               item_addr[index],
               item_value[index],
               item_mask[index],
               seen_prdata,
               seen_pslverr
               ));
        default:
        if (seen_pslverr !== 1'b1 || seen_prdata !== 32'h0)
          fail($sformatf(
               "stim line %0d: read %h expected an error, seen %h pslverr %b",
               item_line[index],
               item_addr[index],
               seen_prdata,
               seen_pslverr
               ));
      endcase
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
    end
  endtask

  task send_beat(input integer index);
    begin
      while (($random % 5) == 0) begin
        s_axis_tvalid = 1'b0;
        next_cycle;
      end
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = item_data[index];
      s_axis_tlast  = item_last[index];
      next_cycle;
      while (seen_s_ready !== 1'b1) begin
        if (seen_s_ready !== 1'b0)
          fail($sformatf("stim line %0d: s_axis_tready unknown", item_line[index]));
        next_cycle;
      end
      last_activity = cycle;
      if (item_last[index]) in_frames = in_frames + 1;
      s_axis_tvalid = 1'b0;
    end
  endtask

  // sequencer
  integer index;
  integer wait_cycles;
  initial begin
    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("FAIL gls: +case=<dir> is required");
      $finish;
    end
    read_stim({case_dir, "/stim.txt"});
    read_expected({case_dir, "/expected.txt"});

    // every flop and memory starts unknown, as does the reset pin
    rst_n = 1'bx;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = 64'h0;
    s_axis_tlast = 1'b0;
    m_axis_tready = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h0;
    pwdata = 32'h0;
    pstrb = 4'h0;
    pprot = 3'h0;
    next_cycle;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) next_cycle;
    rst_n = 1'b1;
    checking = 1'b1;
    last_activity = cycle;

    for (index = 0; index < item_count; index = index + 1) begin
      case (item_kind[index])
        ITEM_BEAT: send_beat(index);
        ITEM_QUIESCE: begin
          while (out_frames < in_frames) next_cycle;
          repeat (QUIESCE_CYCLES) next_cycle;
        end
        default:   apb_access(index);
      endcase
    end

    while (out_index < beat_count) next_cycle;
    repeat (QUIESCE_CYCLES) next_cycle;
    finished = 1'b1;
    if (unknown_cycles != 0) fail($sformatf("unknown output bits in %0d cycles", unknown_cycles));
    $display("PASS gls: %0d input frames, %0d output beats, %0d cycles", in_frames, out_index,
             cycle);
    $finish;
  end

endmodule
