module hrl_hitbuf_checker
  import hrl_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic          [      NUM_CTX-1:0] walk_store_row_sel,
    input logic          [PAYLOAD_BANKS-1:0] emit_word_req,
    input logic          [PAYLOAD_BANKS-1:0] write_word_req,
    input logic          [      NUM_CTX-1:0] fill_ptr_req,
    input logic          [      NUM_CTX-1:0] walk_ptr_req,
    input logic                              ingest_hitbuf_word_en,
    input payload_addr_t                     ingest_hitbuf_word_addr,
    input logic                              emit_hitbuf_word_en,
    input payload_addr_t                     emit_hitbuf_word_addr,
    input logic                              hold_valid_s1,
    input payload_addr_t                     hold_addr_s1,
    input logic                              write_hold,
    input logic                              write_fill
);

  // RAM wrapper enables and gates
  logic [PAYLOAD_BANKS-1:0] bank_en;
  logic [PAYLOAD_BANKS-1:0] bank_gate;
  logic [NUM_CTX-1:0] ptr_gate;

  for (genvar bank = 0; bank < PAYLOAD_BANKS; bank++) begin : g_bank_ram
    assign bank_en[bank]   = g_bank[bank].u_bank.en;
    assign bank_gate[bank] = g_bank[bank].u_bank.gate_en;
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ptr_ram
    assign ptr_gate[ctx] = g_ctx[ctx].u_ptr_table.gate_en;
  end

  // lane blocks, from the addresses
  logic hold_blocked;
  logic fill_blocked;
  logic write_deferred;

  assign hold_blocked = emit_hitbuf_word_en
      && hold_addr_s1.offset[LANE_W-1:0] == emit_hitbuf_word_addr.offset[LANE_W-1:0];
  assign fill_blocked = emit_hitbuf_word_en
      && ingest_hitbuf_word_addr.offset[LANE_W-1:0] == emit_hitbuf_word_addr.offset[LANE_W-1:0];
  assign write_deferred = hold_valid_s1 ? hold_blocked : ingest_hitbuf_word_en && fill_blocked;

  a_ptr_ctx_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_ptr_req & walk_ptr_req) == '0);

  a_word_bank_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (emit_word_req & write_word_req) == '0);

  a_one_word_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_word_req));

  // a bank is clocked in exactly the cycles in which it is accessed
  a_bank_gate_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_gate == (emit_word_req | write_word_req) && bank_gate == bank_en);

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

  // held word
  a_hold_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ingest_hitbuf_word_en && hold_valid_s1 && hold_blocked && fill_blocked))
  else $error("hitbuf: held word %0d:%0d and new word %0d:%0d both blocked by a read",
              hold_addr_s1.segment, hold_addr_s1.offset, ingest_hitbuf_word_addr.segment,
              ingest_hitbuf_word_addr.offset);

  a_hold_written_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_hold == (hold_valid_s1 && !hold_blocked) && !(write_hold && write_fill));

  a_read_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit_hitbuf_word_en && hold_valid_s1 |-> emit_hitbuf_word_addr != hold_addr_s1)
  else $error("hitbuf: read of held word %0d:%0d", hold_addr_s1.segment, hold_addr_s1.offset);

  a_read_not_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit_hitbuf_word_en && ingest_hitbuf_word_en |->
      emit_hitbuf_word_addr != ingest_hitbuf_word_addr)
  else $error("hitbuf: read of word %0d:%0d in its write cycle", ingest_hitbuf_word_addr.segment,
              ingest_hitbuf_word_addr.offset);

  // coverage
  write_deferred_cover :
  cover property (@(posedge clk) disable iff (!rst_n) write_deferred);

  hold_blocked_cover :
  cover property (@(posedge clk) disable iff (!rst_n) hold_valid_s1 && hold_blocked && write_fill);

  hold_and_fill_cover :
  cover property (@(posedge clk) disable iff (!rst_n) hold_valid_s1 && ingest_hitbuf_word_en);

  // write counts for the log
  longint unsigned words;
  longint unsigned deferrals;
  longint unsigned hold_cycles;
  int unsigned hold_age;
  int unsigned hold_age_max;

  initial begin
    words = 0;
    deferrals = 0;
    hold_cycles = 0;
    hold_age = 0;
    hold_age_max = 0;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      words += longint'(ingest_hitbuf_word_en);
      deferrals += longint'(write_deferred);
      hold_cycles += longint'(hold_valid_s1);
      if (hold_valid_s1 && !write_hold) begin
        hold_age++;
      end else begin
        hold_age = 0;
      end
      if (hold_age > hold_age_max) begin
        hold_age_max = hold_age;
      end
    end
  end

  final begin
    $display("hitbuf: %0d payload words, %0d writes deferred by a read, %0d cycles holding a word",
             words, deferrals, hold_cycles);
    $display("hitbuf: a held word was blocked in at most %0d cycles in a row", hold_age_max);
  end

endmodule

bind hrl_hitbuf hrl_hitbuf_checker u_hitbuf_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .walk_store_row_sel     (walk_store_row_sel),
    .emit_word_req          (emit_word_req),
    .write_word_req         (write_word_req),
    .fill_ptr_req           (fill_ptr_req),
    .walk_ptr_req           (walk_ptr_req),
    .ingest_hitbuf_word_en  (ingest_hitbuf_word_en),
    .ingest_hitbuf_word_addr(ingest_hitbuf_word_addr),
    .emit_hitbuf_word_en    (emit_hitbuf_word_en),
    .emit_hitbuf_word_addr  (emit_hitbuf_word_addr),
    .hold_valid_s1          (hold_valid_s1),
    .hold_addr_s1           (hold_word_s1.addr),
    .write_hold             (write_hold),
    .write_fill             (write_fill)
);
