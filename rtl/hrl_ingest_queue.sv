module hrl_ingest_queue #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned DEPTH   = 16,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             push_en,
    input logic [WIDTH-1:0] push_data,

    input  logic               pop_en,
    output logic               head_valid,
    output logic [  WIDTH-1:0] head_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankDepth = DEPTH / NumBanks;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned IndexW = BankAddrW + 2;
  localparam int unsigned HeadEntries = 2;
  localparam int unsigned HeadCountW = 2;
  localparam logic [HeadCountW-1:0] HeadFull = HeadCountW'(HeadEntries);

  // RAM pointers: bit 0 selects the bank, the top bit tells full from empty
  logic [     IndexW-1:0] write_index;
  logic [     IndexW-1:0] read_index;
  logic                   stored_empty;
  logic                   write_bank;
  logic                   read_bank;
  logic                   bypass;
  logic                   ram_write;
  logic                   ram_read;
  logic                   read_s1;
  logic                   read_bank_s1;
  logic [      WIDTH-1:0] bank_rdata   [   NumBanks];

  // head buffer, entry 0 is the queue head
  logic [ HeadCountW-1:0] head_count;
  logic [ HeadCountW-1:0] head_kept;
  logic [      WIDTH-1:0] head_entry   [HeadEntries];
  logic                   head_shift;
  logic                   fill_valid;
  logic [      WIDTH-1:0] fill_data;
  logic [HeadEntries-1:0] fill_load;

  assign stored_empty = write_index == read_index;
  assign write_bank = write_index[0];
  assign read_bank = read_index[0];
  assign head_kept = head_count - HeadCountW'(pop_en);

  // an entry goes straight to the head buffer when nothing older is in the RAM or being read
  assign bypass = push_en && stored_empty && !read_s1 && (head_kept != HeadFull);
  assign ram_write = push_en && !bypass;

  // A write wins its bank and the refused read goes in the next cycle, when the next push is in
  // the other bank. A read is issued only if the head buffer has room for its data.
  assign ram_read = !stored_empty && !(ram_write && (write_bank == read_bank)) &&
                    (head_kept + HeadCountW'(read_s1) < HeadFull);

  // pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index <= '0;
      read_s1 <= 1'b0;
      read_bank_s1 <= 1'b0;
      head_count <= '0;
      count <= '0;
    end else begin
      if (ram_write) begin
        write_index <= write_index + 1'b1;
      end
      if (ram_read) begin
        read_index   <= read_index + 1'b1;
        read_bank_s1 <= read_bank;
      end
      if (ram_read || read_s1) begin
        read_s1 <= ram_read;
      end
      if (pop_en || fill_valid) begin
        head_count <= head_kept + HeadCountW'(fill_valid);
      end
      if (push_en != pop_en) begin
        count <= push_en ? count + 1'b1 : count - 1'b1;
      end
    end
  end

  // RAM banks, even entries in bank 0
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = ram_write && (write_bank == 1'(bank));
    assign bank_read  = ram_read && (read_bank == 1'(bank));

    hrl_ram_sp #(
        .DEPTH(BankDepth),
        .WIDTH(WIDTH)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .gate_en(bank_write || bank_read),
        .en   (bank_write || bank_read),
        .we   (bank_write),
        .addr (bank_write ? write_index[BankAddrW:1] : read_index[BankAddrW:1]),
        .wdata(push_data),
        .rdata(bank_rdata[bank])
    );
  end

  // head buffer fill, from the RAM or the bypass
  assign fill_valid = read_s1 || bypass;
  assign fill_data = read_s1 ? bank_rdata[read_bank_s1] : push_data;
  assign head_shift = pop_en && (head_count == HeadFull);
  assign fill_load[0] = fill_valid && (head_kept == '0);
  assign fill_load[1] = fill_valid && (head_kept == HeadCountW'(1));

  always_ff @(posedge clk) begin
    if (head_shift || fill_load[0]) begin
      head_entry[0] <= head_shift ? head_entry[1] : fill_data;
    end
    if (fill_load[1]) begin
      head_entry[1] <= fill_data;
    end
  end

  assign head_valid = head_count != '0;
  assign head_data  = head_entry[0];

endmodule
