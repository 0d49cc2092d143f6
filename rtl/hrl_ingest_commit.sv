module hrl_ingest_commit
  import hrl_pkg::*;
#(
    parameter build_e BUILD = BUILD_F
) (
    input logic clk,
    input logic rst_n,

    input  logic                      queue_commit_valid,
    input  logic                      queue_commit_hit,
    input  logic          [HIT_W-1:0] queue_commit_number,
    input  hit_row_t                  queue_commit_row,
    input  payload_ptr_t              queue_commit_ptr,
    input  logic                      queue_commit_frame_end,
    input  fill_summary_t             queue_commit_summary,
    output logic                      commit_queue_pop,

    output logic          ingest_ctl_fill_req,
    input  logic          ctl_ingest_fill_grant,
    output logic          ingest_ctl_fill_done,
    output fill_summary_t ingest_ctl_fill_summary,

    output logic                    ingest_store_cell_en,
    output logic                    ingest_store_cell_we,
    output logic                    ingest_store_cell_ctx,
    output logic  [     BANK_W-1:0] ingest_store_cell_bank,
    output logic  [CELL_ADDR_W-1:0] ingest_store_cell_addr,
    output cell_t                   ingest_store_cell_wdata,

    output logic                 ingest_store_row_en,
    output logic                 ingest_store_row_ctx,
    output logic     [HIT_W-1:0] ingest_store_row_addr,
    output hit_row_t             ingest_store_row_wdata,

    output logic                     ingest_hitbuf_ptr_en,
    output logic                     ingest_hitbuf_ptr_ctx,
    output logic         [HIT_W-1:0] ingest_hitbuf_ptr_addr,
    output payload_ptr_t             ingest_hitbuf_ptr_wdata,

    output logic [NUM_CTX-1:0] ingest_pend_set_en,
    output logic [  HIT_W-1:0] ingest_pend_set_hit,

    input cell_t store_cell_rdata[NUM_CTX][NUM_BANKS]
);

  localparam bit HasPayload = (BUILD == BUILD_F);

  // head frame
  logic                            commit_ctx_c0;
  logic                            ctx_granted_c0;
  logic          [HIT_COUNT_W-1:0] committed_c0;
  logic          [HIT_COUNT_W-1:0] committed_next_c0;
  fill_summary_t                   summary_next_c0;
  logic                            read_c0;
  logic          [     BANK_W-1:0] read_bank_c0;
  logic          [CELL_ADDR_W-1:0] read_addr_c0;

  // write stage
  logic                            valid_c1;
  logic                            hit_c1;
  logic                            frame_end_c1;
  logic                            ctx_c1;
  logic          [      HIT_W-1:0] number_c1;
  hit_row_t                        row_c1;
  fill_summary_t                   summary_c1;
  logic          [     BANK_W-1:0] bank_c1;
  logic          [CELL_ADDR_W-1:0] addr_c1;
  logic                            write_c1;
  logic                            collision_c1;
  logic                            cell_write_c1;

  assign commit_queue_pop = queue_commit_valid && ctx_granted_c0 && !valid_c1;
  assign read_c0 = commit_queue_pop && queue_commit_hit;
  assign read_bank_c0 = cell_bank(queue_commit_row.channel, queue_commit_row.bin);
  assign read_addr_c0 = cell_addr(queue_commit_row.channel, queue_commit_row.bin);
  assign committed_next_c0 = committed_c0 + HIT_COUNT_W'(queue_commit_hit);

  always_comb begin
    summary_next_c0 = queue_commit_summary;
    summary_next_c0.committed = committed_next_c0;
  end

  // context request and grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_ctl_fill_req <= 1'b0;
      ctx_granted_c0 <= 1'b0;
      commit_ctx_c0 <= 1'b0;
      committed_c0 <= '0;
    end else begin
      ingest_ctl_fill_req <= queue_commit_valid && !ctx_granted_c0 && !ctl_ingest_fill_grant;
      if (ctl_ingest_fill_grant) begin
        ctx_granted_c0 <= 1'b1;
      end else if (commit_queue_pop && queue_commit_frame_end) begin
        ctx_granted_c0 <= 1'b0;
      end
      if (commit_queue_pop && queue_commit_frame_end) begin
        commit_ctx_c0 <= !commit_ctx_c0;
        committed_c0  <= '0;
      end else if (commit_queue_pop) begin
        committed_c0 <= committed_next_c0;
      end
    end
  end

  // write stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1 <= 1'b0;
      hit_c1 <= 1'b0;
      frame_end_c1 <= 1'b0;
      ingest_ctl_fill_done <= 1'b0;
    end else begin
      valid_c1 <= commit_queue_pop;
      if (commit_queue_pop) begin
        hit_c1 <= queue_commit_hit;
        frame_end_c1 <= queue_commit_frame_end;
      end
      ingest_ctl_fill_done <= valid_c1 && frame_end_c1;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_queue_pop) begin
      ctx_c1 <= commit_ctx_c0;
    end
    if (read_c0) begin
      number_c1 <= queue_commit_number;
      row_c1 <= queue_commit_row;
      bank_c1 <= read_bank_c0;
      addr_c1 <= read_addr_c0;
    end
    if (commit_queue_pop && queue_commit_frame_end) begin
      summary_c1 <= summary_next_c0;
    end
    if (valid_c1 && frame_end_c1) begin
      ingest_ctl_fill_summary <= summary_c1;
    end
  end

  // collision check
  assign write_c1 = valid_c1 && hit_c1;
  assign collision_c1 = store_cell_rdata[ctx_c1][bank_c1].valid;
  assign cell_write_c1 = write_c1 && !collision_c1;

  // cell bank access
  assign ingest_store_cell_en = read_c0 || cell_write_c1;
  assign ingest_store_cell_we = cell_write_c1;
  assign ingest_store_cell_ctx = valid_c1 ? ctx_c1 : commit_ctx_c0;
  assign ingest_store_cell_bank = valid_c1 ? bank_c1 : read_bank_c0;
  assign ingest_store_cell_addr = valid_c1 ? addr_c1 : read_addr_c0;
  assign ingest_store_cell_wdata.valid = 1'b1;
  assign ingest_store_cell_wdata.hit = number_c1;

  // hit table row and pend bit
  assign ingest_store_row_en = write_c1;
  assign ingest_store_row_ctx = ctx_c1;
  assign ingest_store_row_addr = number_c1;
  always_comb begin
    ingest_store_row_wdata = row_c1;
    ingest_store_row_wdata.collision = collision_c1;
  end

  assign ingest_pend_set_en  = write_c1 ? (NUM_CTX'(1) << ctx_c1) : '0;
  assign ingest_pend_set_hit = number_c1;

  // pointer table row
  if (HasPayload) begin : g_ptr
    payload_ptr_t ptr_c1;

    always_ff @(posedge clk) begin
      if (read_c0) begin
        ptr_c1 <= queue_commit_ptr;
      end
    end

    assign ingest_hitbuf_ptr_en = write_c1;
    assign ingest_hitbuf_ptr_ctx = ctx_c1;
    assign ingest_hitbuf_ptr_addr = number_c1;
    assign ingest_hitbuf_ptr_wdata = ptr_c1;
  end else begin : g_ptr_s
    // verilator lint_off UNUSEDSIGNAL
    // no pointer table in this build
    payload_ptr_t unused_ptr;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_ptr = queue_commit_ptr;
    assign ingest_hitbuf_ptr_en = 1'b0;
    assign ingest_hitbuf_ptr_ctx = 1'b0;
    assign ingest_hitbuf_ptr_addr = '0;
    assign ingest_hitbuf_ptr_wdata = '0;
  end

endmodule
