module hrl_ingest_queue #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned DEPTH   = 4,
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

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PtrW-1:0] LastIndex = PtrW'(DEPTH - 1);

  logic [WIDTH-1:0] entries[DEPTH];
  logic [PtrW-1:0] write_index;
  logic [PtrW-1:0] read_index;

  // pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index <= '0;
      count <= '0;
    end else begin
      if (push_en) begin
        write_index <= (write_index == LastIndex) ? '0 : write_index + 1'b1;
      end
      if (pop_en) begin
        read_index <= (read_index == LastIndex) ? '0 : read_index + 1'b1;
      end
      if (push_en && !pop_en) begin
        count <= count + 1'b1;
      end else if (pop_en && !push_en) begin
        count <= count - 1'b1;
      end
    end
  end

  // storage
  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    always_ff @(posedge clk) begin
      if (push_en && (write_index == PtrW'(index))) begin
        entries[index] <= push_data;
      end
    end
  end

  assign head_valid = count != '0;
  assign head_data  = entries[read_index];

endmodule
