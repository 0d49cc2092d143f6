module hrl_hitbuf_checker
  import hrl_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic          [         NUM_CTX-1:0] ctl_store_gate_en,
    input logic          [PAYLOAD_SEGMENTS-1:0] ingest_hitbuf_gate_en,
    input logic          [PAYLOAD_SEGMENTS-1:0] fill_word_req,
    input logic          [PAYLOAD_SEGMENTS-1:0] emit_word_req,
    input logic          [         NUM_CTX-1:0] fill_ptr_req,
    input logic          [         NUM_CTX-1:0] walk_ptr_req,
    input logic                                 ingest_hitbuf_word_en,
    input payload_addr_t                        ingest_hitbuf_word_addr,
    input logic                                 emit_hitbuf_word_en,
    input payload_addr_t                        emit_hitbuf_word_addr
);

  a_word_segment_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_word_req & emit_word_req) == '0);

  a_ptr_ctx_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_ptr_req & walk_ptr_req) == '0);

  // every access falls in a cycle in which the RAM's gate is open
  a_segment_access_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((fill_word_req | emit_word_req) & ~ingest_hitbuf_gate_en) == '0);

  a_ptr_access_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((fill_ptr_req | walk_ptr_req) & ~ctl_store_gate_en) == '0);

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
    .ctl_store_gate_en      (ctl_store_gate_en),
    .ingest_hitbuf_gate_en  (ingest_hitbuf_gate_en),
    .fill_word_req          (fill_word_req),
    .emit_word_req          (emit_word_req),
    .fill_ptr_req           (fill_ptr_req),
    .walk_ptr_req           (walk_ptr_req),
    .ingest_hitbuf_word_en  (ingest_hitbuf_word_en),
    .ingest_hitbuf_word_addr(ingest_hitbuf_word_addr),
    .emit_hitbuf_word_en    (emit_hitbuf_word_en),
    .emit_hitbuf_word_addr  (emit_hitbuf_word_addr)
);
