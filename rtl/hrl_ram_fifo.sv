module hrl_ram_fifo #(
    parameter type item_t = logic,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned NUM_BANKS = 1,
    parameter bit BYPASS_BEHIND_READ = 1'b1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                push,
    input  item_t               push_data,
    input  logic                pop,
    output logic                head_valid,
    output item_t               head_data,
    output logic  [COUNT_W-1:0] count
);

  localparam int unsigned WIDTH = $bits(item_t);
  localparam int unsigned INDEX_W = $clog2(DEPTH) + 1;
  localparam int unsigned BANK_DEPTH = DEPTH / NUM_BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned BANK_SHIFT = $clog2(NUM_BANKS);
  localparam int unsigned BANK_SEL_W = (NUM_BANKS > 1) ? BANK_SHIFT : 1;
  localparam int unsigned HEAD_ENTRIES = 2;
  localparam int unsigned HEAD_COUNT_W = 2;

  if ((1 << BANK_SHIFT) != NUM_BANKS || (1 << $clog2(DEPTH)) != DEPTH) begin : g_size_check
    $error("hrl_ram_fifo: DEPTH and NUM_BANKS must be powers of two");
  end

  // RAM pointers, the low bits select the bank and the top bit tells full from empty
  logic  [     INDEX_W-1:0] write_index;
  logic  [     INDEX_W-1:0] read_index;
  logic                     stored_empty;
  logic  [  BANK_SEL_W-1:0] write_bank;
  logic  [  BANK_SEL_W-1:0] read_bank;
  logic  [  BANK_SEL_W-1:0] read_bank_s1;
  logic                     head_room;
  logic                     bypass;
  logic                     ram_write;
  logic                     ram_read;
  logic                     read_s1;
  logic  [       WIDTH-1:0] bank_rdata   [   NUM_BANKS];
  item_t                    ram_rdata;

  // head buffer, entry 0 is the head
  logic  [HEAD_COUNT_W-1:0] head_count;
  logic  [HEAD_COUNT_W-1:0] head_kept;
  item_t                    head_entries [HEAD_ENTRIES];
  logic  [HEAD_ENTRIES-1:0] head_load;
  logic                     head_shift;
  logic                     arrive;
  item_t                    arrive_data;

  // the word in flight was read from the bank before the read pointer
  if (NUM_BANKS > 1) begin : g_banks
    assign write_bank   = write_index[BANK_SEL_W-1:0];
    assign read_bank    = read_index[BANK_SEL_W-1:0];
    assign read_bank_s1 = read_bank - 1'b1;
  end else begin : g_one_bank
    assign write_bank   = '0;
    assign read_bank    = '0;
    assign read_bank_s1 = '0;
  end

  assign stored_empty = (write_index == read_index);
  assign head_kept = head_count - HEAD_COUNT_W'(pop);
  assign head_room = (head_kept + HEAD_COUNT_W'(read_s1)) < HEAD_COUNT_W'(HEAD_ENTRIES);

  // An entry passes the RAM when the RAM holds nothing and the head buffer has room. With
  // BYPASS_BEHIND_READ clear it also waits while a RAM word is in flight.
  assign bypass = push && stored_empty && head_room && (BYPASS_BEHIND_READ || !read_s1);
  assign ram_write = push && !bypass;

  // A write keeps its bank and the refused read goes in a later cycle. A read is issued only if
  // the head buffer has room for its word.
  assign ram_read = !stored_empty && !(ram_write && (write_bank == read_bank)) && head_room;

  // pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index <= '0;
      read_s1 <= 1'b0;
      head_count <= '0;
      count <= '0;
    end else begin
      if (ram_write) begin
        write_index <= write_index + 1'b1;
      end
      if (ram_read) begin
        read_index <= read_index + 1'b1;
      end
      if (ram_read || read_s1) begin
        read_s1 <= ram_read;
      end
      if (pop || arrive) begin
        head_count <= head_kept + HEAD_COUNT_W'(read_s1) + HEAD_COUNT_W'(bypass);
      end
      if (push != pop) begin
        count <= push ? count + 1'b1 : count - 1'b1;
      end
    end
  end

  // Entry k is stored in bank k mod NUM_BANKS. The gate enable follows push and pop through the
  // bypass and the read decision, so users must drive both from flops, never from RAM read data.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic                   bank_write;
    logic                   bank_read;
    logic [BANK_ADDR_W-1:0] bank_addr;

    assign bank_write = ram_write && (write_bank == BANK_SEL_W'(bank));
    assign bank_read = ram_read && (read_bank == BANK_SEL_W'(bank));
    assign bank_addr = bank_write ? write_index[BANK_SHIFT+:BANK_ADDR_W]
                                  : read_index[BANK_SHIFT+:BANK_ADDR_W];

    hrl_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .gate_en(bank_write || bank_read),
        .en(bank_write || bank_read),
        .we(bank_write),
        .addr(bank_addr),
        .wdata(push_data),
        .rdata(bank_rdata[bank])
    );
  end

  assign ram_rdata = item_t'(bank_rdata[read_bank_s1]);

  // head buffer fill, the RAM word first and a bypassed entry behind it
  assign arrive = read_s1 || bypass;
  assign arrive_data = read_s1 ? ram_rdata : push_data;
  assign head_shift = pop && (head_count == HEAD_COUNT_W'(HEAD_ENTRIES));
  assign head_load[0] = head_shift || (arrive && (head_kept == '0));
  assign head_load[1] = (arrive && (head_kept == HEAD_COUNT_W'(1))) || (read_s1 && bypass);

  always_ff @(posedge clk) begin
    if (head_load[0]) begin
      head_entries[0] <= head_shift ? head_entries[1] : arrive_data;
    end
    if (head_load[1]) begin
      head_entries[1] <= bypass ? push_data : ram_rdata;
    end
  end

  assign head_valid = (head_count != '0);
  assign head_data  = head_entries[0];

endmodule
