module hrl_hitbuf_checker
  import hrl_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic          [         NUM_CTX-1:0] walk_store_row_sel,
    input logic          [PAYLOAD_SEGMENTS-1:0] fill_word_req,
    input logic          [PAYLOAD_SEGMENTS-1:0] emit_word_req,
    input logic          [         NUM_CTX-1:0] fill_ptr_req,
    input logic          [         NUM_CTX-1:0] walk_ptr_req,
    input logic                                 ingest_hitbuf_word_en,
    input payload_addr_t                        ingest_hitbuf_word_addr,
    input logic                                 emit_hitbuf_word_en,
    input payload_addr_t                        emit_hitbuf_word_addr
);

  // RAM wrapper enables and gates
  logic [PAYLOAD_SEGMENTS-1:0] segment_en;
  logic [PAYLOAD_SEGMENTS-1:0] segment_gate;
  logic [NUM_CTX-1:0] ptr_gate;

  for (genvar segment = 0; segment < PAYLOAD_SEGMENTS; segment++) begin : g_segment_ram
    assign segment_en[segment]   = g_segment[segment].u_segment.en;
    assign segment_gate[segment] = g_segment[segment].u_segment.gate_en;
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ptr_ram
    assign ptr_gate[ctx] = g_ctx[ctx].u_ptr_table.gate_en;
  end

  a_word_segment_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_word_req & emit_word_req) == '0);

  a_ptr_ctx_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_ptr_req & walk_ptr_req) == '0);

  // a segment is clocked in exactly the cycles in which it is accessed
  a_segment_gate_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      segment_gate == (fill_word_req | emit_word_req) && segment_gate == segment_en);

  a_ptr_access_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((fill_ptr_req | walk_ptr_req) & ~ptr_gate) == '0);

  // the row address follows one source, so the row gate decoded from it is the accessed row
  a_ptr_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_ptr_req & walk_store_row_sel) == '0);

  a_ingest_segment_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_hitbuf_word_en |-> ingest_hitbuf_word_addr.segment < SEGMENT_W'(PAYLOAD_SEGMENTS));

  a_emit_segment_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit_hitbuf_word_en |-> emit_hitbuf_word_addr.segment < SEGMENT_W'(PAYLOAD_SEGMENTS));

endmodule

bind hrl_hitbuf hrl_hitbuf_checker u_hitbuf_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .walk_store_row_sel     (walk_store_row_sel),
    .fill_word_req          (fill_word_req),
    .emit_word_req          (emit_word_req),
    .fill_ptr_req           (fill_ptr_req),
    .walk_ptr_req           (walk_ptr_req),
    .ingest_hitbuf_word_en  (ingest_hitbuf_word_en),
    .ingest_hitbuf_word_addr(ingest_hitbuf_word_addr),
    .emit_hitbuf_word_en    (emit_hitbuf_word_en),
    .emit_hitbuf_word_addr  (emit_hitbuf_word_addr)
);
