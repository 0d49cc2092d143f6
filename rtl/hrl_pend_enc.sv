module hrl_pend_enc #(
    parameter  int unsigned NUM_GROUPS  = 32,
    parameter  int unsigned GROUP_W     = 32,
    localparam int unsigned GROUP_IDX_W = $clog2(NUM_GROUPS),
    localparam int unsigned BIT_IDX_W   = $clog2(GROUP_W),
    localparam int unsigned HIT_IDX_W   = GROUP_IDX_W + BIT_IDX_W
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic [NUM_GROUPS-1:0]              pend_group_load,
    input  logic [NUM_GROUPS-1:0][GROUP_W-1:0] pend_bits,
    output logic                               enc_cand_valid,
    output logic [ HIT_IDX_W-1:0]              enc_cand
);

  typedef struct packed {
    logic                 valid;
    logic [BIT_IDX_W-1:0] index;
  } level1_t;

  typedef struct packed {
    logic                 valid;
    logic [HIT_IDX_W-1:0] hit;
  } level2_t;

  logic [NUM_GROUPS-1:0] group_changed_s1;
  level1_t [NUM_GROUPS-1:0] level1_s2;
  logic level1_load_s2;
  level2_t level2_s3;

  function automatic level1_t highest_bit(input logic [GROUP_W-1:0] bits);
    level1_t result;
    result = '0;
    for (int unsigned position = 0; position < GROUP_W; position++) begin
      if (bits[position]) begin
        result.valid = 1'b1;
        result.index = BIT_IDX_W'(position);
      end
    end
    return result;
  endfunction

  function automatic level2_t highest_group(input level1_t [NUM_GROUPS-1:0] groups);
    level2_t result;
    result = '0;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      if (groups[group].valid) begin
        result.valid = 1'b1;
        result.hit   = {GROUP_IDX_W'(group), groups[group].index};
      end
    end
    return result;
  endfunction

  // changed groups, kept until the gated clock runs again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_changed_s1 <= '0;
    end else begin
      group_changed_s1 <= pend_group_load;
    end
  end

  // first level, one register per group
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_level1
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        level1_s2[group] <= '0;
      end else if (group_changed_s1[group]) begin
        level1_s2[group] <= highest_bit(pend_bits[group]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level1_load_s2 <= 1'b0;
    end else begin
      level1_load_s2 <= |group_changed_s1;
    end
  end

  // second level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level2_s3 <= '0;
    end else if (level1_load_s2) begin
      level2_s3 <= highest_group(level1_s2);
    end
  end

  assign enc_cand_valid = level2_s3.valid;
  assign enc_cand = level2_s3.hit;

endmodule
