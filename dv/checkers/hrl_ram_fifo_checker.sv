module hrl_ram_fifo_checker #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned NUM_BANKS = 1,
    parameter bit BYPASS_BEHIND_READ = 1'b1,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1),
    parameter int unsigned INDEX_W = $clog2(DEPTH) + 1,
    parameter int unsigned BANK_SEL_W = 1,
    parameter int unsigned HEAD_COUNT_W = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    push,
    input logic [       WIDTH-1:0] push_data,
    input logic                    pop,
    input logic                    head_valid,
    input logic [       WIDTH-1:0] head_data,
    input logic [     COUNT_W-1:0] count,
    input logic [     INDEX_W-1:0] write_index,
    input logic [     INDEX_W-1:0] read_index,
    input logic                    stored_empty,
    input logic [  BANK_SEL_W-1:0] write_bank,
    input logic [  BANK_SEL_W-1:0] read_bank,
    input logic                    read_s1,
    input logic [HEAD_COUNT_W-1:0] head_count,
    input logic [HEAD_COUNT_W-1:0] head_kept,
    input logic                    bypass,
    input logic                    ram_write,
    input logic                    ram_read
);

  localparam int unsigned HEAD_ENTRIES = 2;
  localparam int unsigned MODEL_INDEX_W = $clog2(DEPTH);

  default clocking cb @(posedge clk);
  endclocking

  // verilator lint_off SYNCASYNCNET
  // properties sample the reset in the clock domain, the checker flops reset asynchronously
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // reference queue
  logic [        WIDTH-1:0] model             [DEPTH];
  logic [MODEL_INDEX_W-1:0] model_write_index;
  logic [MODEL_INDEX_W-1:0] model_read_index;
  logic [      COUNT_W-1:0] model_count;
  logic [      COUNT_W-1:0] parts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_write_index <= '0;
      model_read_index <= '0;
      model_count <= '0;
    end else begin
      if (push) begin
        model[model_write_index] <= push_data;
        model_write_index <= model_write_index + 1'b1;
      end
      if (pop) begin
        model_read_index <= model_read_index + 1'b1;
      end
      model_count <= model_count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // entries in the RAM, in flight from the RAM and in the head buffer
  assign parts = COUNT_W'(write_index - read_index) + COUNT_W'(read_s1) + COUNT_W'(head_count);

  a_no_push_when_full :
  assert property (push |-> count < COUNT_W'(DEPTH));

  a_no_pop_when_empty :
  assert property (pop |-> head_valid && count != '0);

  a_count :
  assert property (count == model_count);

  a_count_parts :
  assert property (count == parts);

  a_push_and_pop :
  assert property (push && pop |=> count == $past(count));

  a_order :
  assert property (pop |-> head_data == model[model_read_index]);

  a_head_room :
  assert property (32'(head_count) + 32'(read_s1) <= HEAD_ENTRIES &&
                   32'(head_kept) + 32'(read_s1) + 32'(bypass) <= HEAD_ENTRIES);

  a_bypass_when_empty :
  assert property (bypass |-> stored_empty && (BYPASS_BEHIND_READ || !read_s1));

  a_bank_single_access :
  assert property (!(ram_read && ram_write && read_bank == write_bank));

  // With one bank every push refuses the read, so the head fills only in a cycle without a push.
  if (NUM_BANKS > 1) begin : g_banks
    a_head_fills :
    assert property (count != '0 && !head_valid |-> ##[1:3] head_valid);
  end else begin : g_one_bank
    a_head_fills :
    assert property (count != '0 && !head_valid && !push |-> ##[1:2] head_valid);
  end

endmodule

bind hrl_ram_fifo hrl_ram_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .NUM_BANKS(NUM_BANKS),
    .BYPASS_BEHIND_READ(BYPASS_BEHIND_READ),
    .COUNT_W(COUNT_W),
    .INDEX_W(INDEX_W),
    .BANK_SEL_W(BANK_SEL_W),
    .HEAD_COUNT_W(HEAD_COUNT_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_data(push_data),
    .pop(pop),
    .head_valid(head_valid),
    .head_data(head_data),
    .count(count),
    .write_index(write_index),
    .read_index(read_index),
    .stored_empty(stored_empty),
    .write_bank(write_bank),
    .read_bank(read_bank),
    .read_s1(read_s1),
    .head_count(head_count),
    .head_kept(head_kept),
    .bypass(bypass),
    .ram_write(ram_write),
    .ram_read(ram_read)
);
