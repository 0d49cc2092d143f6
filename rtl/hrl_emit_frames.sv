module hrl_emit_frames
  import hrl_pkg::*;
  import hrl_emit_pkg::*;
#(
    parameter  int unsigned DEPTH   = EMIT_FRAMES,
    localparam int unsigned INDEX_W = $clog2(DEPTH)
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           push,
    input  frame_summary_t push_item,
    input  logic           pop,
    output logic           head_valid,
    output frame_summary_t head
);

  localparam int unsigned HEAD_DEPTH = 2;
  localparam int unsigned HEAD_COUNT_W = 2;
  localparam int unsigned ITEM_W = $bits(frame_summary_t);

  // two flops at the head, so the reader sees the oldest frame without RAM latency
  frame_summary_t                    head_items      [HEAD_DEPTH];
  logic           [HEAD_COUNT_W-1:0] head_count;
  logic           [HEAD_COUNT_W-1:0] head_kept;
  logic           [HEAD_COUNT_W-1:0] head_next;
  logic           [       INDEX_W:0] write_index;
  logic           [       INDEX_W:0] read_index;
  logic                              body_empty;
  logic                              read_pending_s1;
  logic                              bypass;
  logic                              ram_write;
  logic                              ram_read;
  frame_summary_t                    ram_rdata;
  frame_summary_t                    arrive_item;
  logic                              arrive;
  logic                              arrive_second;

  assign body_empty = (write_index == read_index);
  assign head_kept = head_count - HEAD_COUNT_W'(pop);

  // A frame passes straight to the head when the RAM holds nothing and the head has room for it
  // behind a word still being read, so the order is kept.
  assign bypass = push && body_empty
      && ((head_kept + HEAD_COUNT_W'(read_pending_s1)) < HEAD_COUNT_W'(HEAD_DEPTH));
  assign ram_write = push && !bypass;

  // the write has the port; a read is issued only if its word will find room at the head
  assign ram_read = !ram_write && !body_empty
      && ((head_kept + HEAD_COUNT_W'(read_pending_s1)) < HEAD_COUNT_W'(HEAD_DEPTH));

  hrl_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(ITEM_W)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .gate_en(ram_write || ram_read),
      .en   (ram_write || ram_read),
      .we   (ram_write),
      .addr (ram_write ? write_index[INDEX_W-1:0] : read_index[INDEX_W-1:0]),
      .wdata(push_item),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index     <= '0;
      read_index      <= '0;
      read_pending_s1 <= 1'b0;
    end else begin
      if (ram_write) begin
        write_index <= write_index + 1'b1;
      end
      if (ram_read) begin
        read_index <= read_index + 1'b1;
      end
      if (ram_read || read_pending_s1) begin
        read_pending_s1 <= ram_read;
      end
    end
  end

  // head buffer: a word read from the RAM lands first, then a frame that bypasses the RAM
  assign arrive = read_pending_s1 || bypass;
  assign arrive_second = read_pending_s1 && bypass;
  assign arrive_item = read_pending_s1 ? ram_rdata : push_item;
  assign head_next = head_kept + HEAD_COUNT_W'(read_pending_s1) + HEAD_COUNT_W'(bypass);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_count <= '0;
    end else if (pop || arrive) begin
      head_count <= head_next;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      head_items[0] <= head_items[1];
    end
    if (arrive) begin
      head_items[head_kept[0]] <= arrive_item;
    end
    if (arrive_second) begin
      head_items[1] <= push_item;
    end
  end

  assign head_valid = (head_count != '0);
  assign head = head_items[0];

endmodule
