module hrl_hitbuf_checker
  import hrl_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_SLOTS-1:0] fill_word_req,
    input logic [NUM_SLOTS-1:0] emit_word_req,
    input logic [  NUM_CTX-1:0] fill_ptr_req,
    input logic [  NUM_CTX-1:0] walk_ptr_req,
    input logic                 ingest_hitbuf_word_en,
    input logic [   SLOT_W-1:0] ingest_hitbuf_word_slot,
    input logic                 emit_hitbuf_word_en,
    input logic [   SLOT_W-1:0] emit_hitbuf_word_slot
);

  a_word_slot_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_word_req & emit_word_req) == '0);

  a_ptr_ctx_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_ptr_req & walk_ptr_req) == '0);

  a_ingest_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_hitbuf_word_en |-> ingest_hitbuf_word_slot < SLOT_W'(NUM_SLOTS));

  a_emit_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit_hitbuf_word_en |-> emit_hitbuf_word_slot < SLOT_W'(NUM_SLOTS));

endmodule

bind hrl_hitbuf hrl_hitbuf_checker u_hitbuf_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .fill_word_req          (fill_word_req),
    .emit_word_req          (emit_word_req),
    .fill_ptr_req           (fill_ptr_req),
    .walk_ptr_req           (walk_ptr_req),
    .ingest_hitbuf_word_en  (ingest_hitbuf_word_en),
    .ingest_hitbuf_word_slot(ingest_hitbuf_word_slot),
    .emit_hitbuf_word_en    (emit_hitbuf_word_en),
    .emit_hitbuf_word_slot  (emit_hitbuf_word_slot)
);
