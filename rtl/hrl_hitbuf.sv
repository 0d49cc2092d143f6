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

  localparam int unsigned PAYLOAD_BANK_W = $clog2(PAYLOAD_BANKS);

  if (PAYLOAD_SEGMENTS % PAYLOAD_LANES != 0) begin : g_group_check
    $error("hrl_hitbuf: PAYLOAD_SEGMENTS must be a multiple of PAYLOAD_LANES");
  end

  if (PAYLOAD_LANES != (1 << LANE_W) || PAYLOAD_BANKS != PAYLOAD_SEGMENTS) begin : g_lane_check
    $error("hrl_hitbuf: PAYLOAD_LANES must be 2**LANE_W and PAYLOAD_BANKS equal PAYLOAD_SEGMENTS");
  end

  typedef struct packed {
    logic                      en;
    logic                      we;
    logic [SEGMENT_ADDR_W-1:0] addr;
    logic [AXIS_IN_W-1:0]      wdata;
  } word_req_t;

  typedef struct packed {
    payload_addr_t        addr;
    logic [AXIS_IN_W-1:0] wdata;
  } word_write_t;

  typedef struct packed {
    logic             en;
    logic             we;
    logic [HIT_W-1:0] addr;
    payload_ptr_t     wdata;
  } ptr_req_t;

  logic         [   PAYLOAD_BANKS-1:0] emit_word_req;
  logic         [   PAYLOAD_BANKS-1:0] fill_word_req;
  logic         [   PAYLOAD_BANKS-1:0] hold_word_req;
  logic         [   PAYLOAD_BANKS-1:0] write_word_req;
  logic         [         NUM_CTX-1:0] fill_ptr_req;
  logic         [         NUM_CTX-1:0] walk_ptr_req;

  logic         [  PAYLOAD_BANK_W-1:0] emit_bank;
  logic         [  PAYLOAD_BANK_W-1:0] fill_bank;
  logic         [  PAYLOAD_BANK_W-1:0] hold_bank;
  logic         [          LANE_W-1:0] emit_lane;
  logic         [          LANE_W-1:0] fill_lane;
  logic         [          LANE_W-1:0] hold_lane;
  logic         [  SEGMENT_ADDR_W-1:0] emit_bank_addr;
  logic         [  SEGMENT_ADDR_W-1:0] write_bank_addr;

  word_write_t                         fill_word;
  word_write_t                         write_word;
  word_write_t                         hold_word_s1;
  logic                                hold_valid_s1;
  logic                                hold_blocked;
  logic                                fill_blocked;
  logic                                write_hold;
  logic                                write_fill;
  logic                                hold_keep;
  logic                                hold_load;
  logic                                hold_update;

  logic         [       AXIS_IN_W-1:0] bank_rdata      [   PAYLOAD_BANKS];
  payload_ptr_t                        ptr_rdata       [         NUM_CTX];
  logic         [  PAYLOAD_BANK_W-1:0] emit_bank_s1;
  logic                                walk_ctx_s1;

  function automatic logic [PAYLOAD_BANK_W-1:0] payload_bank(payload_addr_t addr);
    return {addr.segment[SEGMENT_W-1:LANE_W], addr.offset[LANE_W-1:0]};
  endfunction

  function automatic logic [SEGMENT_ADDR_W-1:0] payload_bank_addr(payload_addr_t addr);
    return {addr.segment[LANE_W-1:0], addr.offset[SEGMENT_ADDR_W-1:LANE_W]};
  endfunction

  // bank and lane of each access
  assign fill_word.addr = ingest_hitbuf_word_addr;
  assign fill_word.wdata = ingest_hitbuf_word_wdata;

  assign emit_bank = payload_bank(emit_hitbuf_word_addr);
  assign fill_bank = payload_bank(ingest_hitbuf_word_addr);
  assign hold_bank = payload_bank(hold_word_s1.addr);
  assign emit_lane = emit_hitbuf_word_addr.offset[LANE_W-1:0];
  assign fill_lane = ingest_hitbuf_word_addr.offset[LANE_W-1:0];
  assign hold_lane = hold_word_s1.addr.offset[LANE_W-1:0];
  assign emit_bank_addr = payload_bank_addr(emit_hitbuf_word_addr);

  // A read blocks its lane in every group. Comparing lanes alone keeps the emitter's segment off
  // the write choice and so off the clock gate enables.
  assign hold_blocked = emit_hitbuf_word_en && (hold_lane == emit_lane);
  assign fill_blocked = emit_hitbuf_word_en && (fill_lane == emit_lane);
  assign write_hold = hold_valid_s1 && !hold_blocked;
  assign write_fill = ingest_hitbuf_word_en && !write_hold && !fill_blocked;
  assign write_word = write_hold ? hold_word_s1 : fill_word;
  assign write_bank_addr = payload_bank_addr(write_word.addr);

  // held word
  assign hold_keep = hold_valid_s1 && !write_hold;
  assign hold_load = ingest_hitbuf_word_en && !write_fill;
  assign hold_update = write_hold || ingest_hitbuf_word_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_s1 <= 1'b0;
    end else if (hold_update) begin
      hold_valid_s1 <= hold_keep || hold_load;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_load) begin
      hold_word_s1 <= fill_word;
    end
  end

  // payload banks
  for (genvar bank = 0; bank < PAYLOAD_BANKS; bank++) begin : g_bank
    word_req_t word_req;
    logic [AXIS_IN_W-1:0] word_rdata;

    assign emit_word_req[bank] = emit_hitbuf_word_en && (emit_bank == PAYLOAD_BANK_W'(bank));
    assign fill_word_req[bank] = ingest_hitbuf_word_en && (fill_bank == PAYLOAD_BANK_W'(bank));
    assign hold_word_req[bank] = hold_valid_s1 && (hold_bank == PAYLOAD_BANK_W'(bank));
    assign write_word_req[bank] = (write_hold && hold_word_req[bank])
        || (write_fill && fill_word_req[bank]);

    // a read and the chosen write are in different lanes, so never in one bank
    always_comb begin
      word_req = '0;
      if (emit_word_req[bank]) begin
        word_req.en   = 1'b1;
        word_req.addr = emit_bank_addr;
      end else if (write_word_req[bank]) begin
        word_req.en = 1'b1;
        word_req.we = 1'b1;
        word_req.addr = write_bank_addr;
        word_req.wdata = write_word.wdata;
      end
    end

    // every term of the gate comes from flops: the emitter's beat issue, the registered write of
    // parse and the held word
    hrl_ram_sp #(
        .DEPTH       (SEGMENT_WORDS),
        .WIDTH       (AXIS_IN_W),
        .GATE_BY_ADDR(1'b0)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .gate_en(emit_word_req[bank] || write_word_req[bank]),
        .en   (word_req.en),
        .we   (word_req.we),
        .addr (word_req.addr),
        .wdata(word_req.wdata),
        .rdata(word_rdata)
    );

    assign bank_rdata[bank] = word_rdata;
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
      emit_bank_s1 <= '0;
    end else if (emit_hitbuf_word_en) begin
      emit_bank_s1 <= emit_bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_ctx_s1 <= 1'b0;
    end else if (walk_store_row_en) begin
      walk_ctx_s1 <= walk_store_row_ctx;
    end
  end

  assign hitbuf_emit_word_rdata = bank_rdata[emit_bank_s1];
  assign hitbuf_walk_ptr_rdata  = ptr_rdata[walk_ctx_s1];

endmodule
