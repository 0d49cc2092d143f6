module hrl_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n,
    output logic rst_sync_ready
);

  logic release_first_q;
  logic release_last_q;
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_first_q <= 1'b0;
      release_last_q  <= 1'b0;
    end else begin
      release_first_q <= 1'b1;
      release_last_q  <= release_first_q;
    end
  end

  assign rst_sync_n = release_last_q;

  // Copy of the last stage for use as data, so the reset tree stays on reset pins. It holds
  // once set, which keeps synthesis from merging it with the last stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (!ready_q) begin
      ready_q <= release_first_q;
    end
  end

  assign rst_sync_ready = ready_q;

endmodule
