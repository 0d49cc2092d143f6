module hrl_hitbuf
  import hrl_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          ingest_hitbuf_word_en,
    input  payload_addr_t                 ingest_hitbuf_word_addr,
    input  logic          [AXIS_IN_W-1:0] ingest_hitbuf_word_wdata,
    input  logic                          emit_hitbuf_word_en,
    input  payload_addr_t                 emit_hitbuf_word_addr,
    output logic          [AXIS_IN_W-1:0] hitbuf_emit_word_rdata,
    input  logic                          ingest_hitbuf_ptr_en,
    input  logic                          ingest_hitbuf_ptr_ctx,
    input  logic          [    HIT_W-1:0] ingest_hitbuf_ptr_addr,
    input  payload_ptr_t                  ingest_hitbuf_ptr_wdata,
    input  logic                          walk_store_row_en,
    input  logic                          walk_store_row_ctx,
    input  logic          [    HIT_W-1:0] walk_store_row_addr,
    input  logic          [  NUM_CTX-1:0] walk_store_row_sel,
    output payload_ptr_t                  hitbuf_walk_ptr_rdata
);

  typedef struct packed {
    logic                      en;
    logic                      we;
    logic [SEGMENT_ADDR_W-1:0] addr;
    logic [AXIS_IN_W-1:0]      wdata;
  } word_req_t;

  typedef struct packed {
    logic             en;
    logic             we;
    logic [HIT_W-1:0] addr;
    payload_ptr_t     wdata;
  } ptr_req_t;

  logic         [PAYLOAD_SEGMENTS-1:0] fill_word_req;
  logic         [PAYLOAD_SEGMENTS-1:0] emit_word_req;
  logic         [         NUM_CTX-1:0] fill_ptr_req;
  logic         [         NUM_CTX-1:0] walk_ptr_req;

  logic         [       AXIS_IN_W-1:0] segment_rdata   [PAYLOAD_SEGMENTS];
  payload_ptr_t                        ptr_rdata       [         NUM_CTX];
  logic         [       SEGMENT_W-1:0] emit_segment_s1;
  logic                                walk_ctx_s1;

  // payload segments; a frame's words are read only after its parse has ended, so ingest and
  // emit never meet in one segment
  for (genvar segment = 0; segment < PAYLOAD_SEGMENTS; segment++) begin : g_segment
    word_req_t word_req;
    logic [AXIS_IN_W-1:0] word_rdata;

    assign fill_word_req[segment] = ingest_hitbuf_word_en
        && (ingest_hitbuf_word_addr.segment == SEGMENT_W'(segment));
    assign emit_word_req[segment] = emit_hitbuf_word_en
        && (emit_hitbuf_word_addr.segment == SEGMENT_W'(segment));

    always_comb begin
      word_req = '0;
      if (fill_word_req[segment]) begin
        word_req.en = 1'b1;
        word_req.we = 1'b1;
        word_req.addr = ingest_hitbuf_word_addr.offset;
        word_req.wdata = ingest_hitbuf_word_wdata;
      end else if (emit_word_req[segment]) begin
        word_req.en   = 1'b1;
        word_req.addr = emit_hitbuf_word_addr.offset;
      end
    end

    // Both requests come from flops (the registered write and the beat issue of emit), so the
    // gate follows the access.
    hrl_ram_sp #(
        .DEPTH       (SEGMENT_WORDS),
        .WIDTH       (AXIS_IN_W),
        .GATE_BY_ADDR(1'b0)
    ) u_segment (
        .clk  (clk),
        .rst_n(rst_n),
        .gate_en(fill_word_req[segment] || emit_word_req[segment]),
        .en   (word_req.en),
        .we   (word_req.we),
        .addr (word_req.addr),
        .wdata(word_req.wdata),
        .rdata(word_rdata)
    );

    assign segment_rdata[segment] = word_rdata;
  end

  // pointer tables, ingest writes before walk reads
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    ptr_req_t ptr_req;
    payload_ptr_t table_rdata;

    assign fill_ptr_req[ctx] = ingest_hitbuf_ptr_en && (ingest_hitbuf_ptr_ctx == 1'(ctx));
    assign walk_ptr_req[ctx] = walk_store_row_en && (walk_store_row_ctx == 1'(ctx));

    always_comb begin
      ptr_req = '0;
      if (fill_ptr_req[ctx]) begin
        ptr_req.en = 1'b1;
        ptr_req.we = 1'b1;
        ptr_req.addr = ingest_hitbuf_ptr_addr;
        ptr_req.wdata = ingest_hitbuf_ptr_wdata;
      end else if (walk_store_row_sel[ctx]) begin
        ptr_req.en   = walk_ptr_req[ctx];
        ptr_req.addr = walk_store_row_addr;
      end
    end

    // as for the hit table, the walk address is steered by the row select flops
    hrl_ram_sp #(
        .DEPTH       (MAX_HITS),
        .WIDTH       ($bits(payload_ptr_t)),
        .GATE_BY_ADDR(1'b1)
    ) u_ptr_table (
        .clk  (clk),
        .rst_n(rst_n),
        .gate_en(fill_ptr_req[ctx] || walk_store_row_sel[ctx]),
        .en   (ptr_req.en),
        .we   (ptr_req.we),
        .addr (ptr_req.addr),
        .wdata(ptr_req.wdata),
        .rdata(table_rdata)
    );

    assign ptr_rdata[ctx] = table_rdata;
  end

  // read data follows the last read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_segment_s1 <= '0;
    end else if (emit_hitbuf_word_en) begin
      emit_segment_s1 <= emit_hitbuf_word_addr.segment;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_ctx_s1 <= 1'b0;
    end else if (walk_store_row_en) begin
      walk_ctx_s1 <= walk_store_row_ctx;
    end
  end

  assign hitbuf_emit_word_rdata = segment_rdata[emit_segment_s1];
  assign hitbuf_walk_ptr_rdata  = ptr_rdata[walk_ctx_s1];

endmodule
