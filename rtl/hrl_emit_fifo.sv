module hrl_emit_fifo #(
    parameter type item_t = logic,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                push,
    input  item_t               push_item,
    input  logic                pop,
    output item_t               head,
    output logic                empty,
    output logic                full,
    output logic  [COUNT_W-1:0] count
);

  item_t             entries   [DEPTH];
  logic  [PTR_W-1:0] write_ptr;
  logic  [PTR_W-1:0] read_ptr;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (pop) begin
        read_ptr <= next_ptr(read_ptr);
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // storage
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_ptr] <= push_item;
    end
  end

  assign head  = entries[read_ptr];
  assign empty = (count == '0);
  assign full  = (count == COUNT_W'(DEPTH));

endmodule
