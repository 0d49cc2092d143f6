module hrl_idstore_scrub
  import hrl_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   ctl_store_scrub_start,
    input  logic                   ctl_store_scrub_ctx,
    input  logic [HIT_COUNT_W-1:0] ctl_store_scrub_hits,
    input  logic [       CH_W-1:0] store_scrub_row_channel,
    input  logic [      BIN_W-1:0] store_scrub_row_bin,
    input  logic                   store_scrub_row_collision,
    output logic                   scrub_store_row_en,
    output logic                   scrub_store_row_ctx,
    output logic [      HIT_W-1:0] scrub_store_row_addr,
    output logic                   scrub_store_cell_en,
    output logic                   scrub_store_cell_ctx,
    output logic [     BANK_W-1:0] scrub_store_cell_bank,
    output logic [CELL_ADDR_W-1:0] scrub_store_cell_addr,
    output logic                   store_ctl_scrub_done
);

  logic empty_s0;
  logic read_active_s1;
  logic ctx_s1;
  logic [HIT_W-1:0] row_s1;
  logic [HIT_W-1:0] last_row_s1;
  logic last_read_s1;
  logic row_valid_s2;
  logic row_last_s2;
  logic clear_s3;
  logic clear_last_s3;
  logic [BANK_W-1:0] clear_bank_s3;
  logic [CELL_ADDR_W-1:0] clear_addr_s3;
  logic done_s4;

  assign empty_s0 = ctl_store_scrub_hits == '0;
  assign last_read_s1 = row_s1 == last_row_s1;

  // row reads, one per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_s1 <= 1'b0;
    end else if (ctl_store_scrub_start) begin
      read_active_s1 <= !empty_s0;
    end else if (read_active_s1 && last_read_s1) begin
      read_active_s1 <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_s1 <= 1'b0;
      last_row_s1 <= '0;
    end else if (ctl_store_scrub_start) begin
      ctx_s1 <= ctl_store_scrub_ctx;
      last_row_s1 <= HIT_W'(ctl_store_scrub_hits - 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_s1 <= '0;
    end else if (ctl_store_scrub_start) begin
      row_s1 <= '0;
    end else if (read_active_s1) begin
      row_s1 <= row_s1 + 1'b1;
    end
  end

  assign scrub_store_row_en   = read_active_s1;
  assign scrub_store_row_ctx  = ctx_s1;
  assign scrub_store_row_addr = row_s1;

  // row data returns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_s2 <= 1'b0;
      row_last_s2  <= 1'b0;
    end else begin
      row_valid_s2 <= read_active_s1;
      row_last_s2  <= read_active_s1 && last_read_s1;
    end
  end

  // cell clears, skipping collision rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_s3 <= 1'b0;
      clear_last_s3 <= 1'b0;
    end else begin
      clear_s3 <= row_valid_s2 && !store_scrub_row_collision;
      clear_last_s3 <= row_last_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_s2) begin
      clear_bank_s3 <= cell_bank(store_scrub_row_channel, store_scrub_row_bin);
      clear_addr_s3 <= cell_addr(store_scrub_row_channel, store_scrub_row_bin);
    end
  end

  assign scrub_store_cell_en   = clear_s3;
  assign scrub_store_cell_ctx  = ctx_s1;
  assign scrub_store_cell_bank = clear_bank_s3;
  assign scrub_store_cell_addr = clear_addr_s3;

  // done after the last clear, or at once for an empty frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s4 <= 1'b0;
    end else begin
      done_s4 <= clear_last_s3 || (ctl_store_scrub_start && empty_s0);
    end
  end

  assign store_ctl_scrub_done = done_s4;

endmodule
