module hrl_pend
  import hrl_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                ctl_pend_gate_en,
    input  logic                ctl_pend_clear_all,
    input  logic                ingest_pend_set_en,
    input  logic [   HIT_W-1:0] ingest_pend_set_hit,
    input  logic                walk_pend_clear_en,
    input  logic [   HIT_W-1:0] walk_pend_clear_hit,
    output logic [MAX_HITS-1:0] pend_walk_pending,
    output logic                pend_walk_cand_valid,
    output logic [   HIT_W-1:0] pend_walk_cand
);

  localparam int unsigned BIT_IDX_W = HIT_W / 2;
  localparam int unsigned GROUP_IDX_W = HIT_W - BIT_IDX_W;
  localparam int unsigned GROUP_W = 1 << BIT_IDX_W;
  localparam int unsigned NUM_GROUPS = 1 << GROUP_IDX_W;

  logic gclk;
  logic [GROUP_IDX_W-1:0] set_group_s0;
  logic [BIT_IDX_W-1:0] set_bit_s0;
  logic [GROUP_IDX_W-1:0] clear_group_s0;
  logic [BIT_IDX_W-1:0] clear_bit_s0;
  logic [NUM_GROUPS-1:0] group_load_s0;
  logic [NUM_GROUPS-1:0][GROUP_W-1:0] group_next_s0;
  logic [NUM_GROUPS-1:0][GROUP_W-1:0] pend_s1;

  hrl_clkgate u_clkgate (
      .clk    (clk),
      .en     (ctl_pend_gate_en),
      .test_en(1'b0),
      .gclk   (gclk)
  );

  assign set_group_s0 = ingest_pend_set_hit[HIT_W-1:BIT_IDX_W];
  assign set_bit_s0 = ingest_pend_set_hit[BIT_IDX_W-1:0];
  assign clear_group_s0 = walk_pend_clear_hit[HIT_W-1:BIT_IDX_W];
  assign clear_bit_s0 = walk_pend_clear_hit[BIT_IDX_W-1:0];

  // pending register, one enable per group
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    logic set_hit_s0;
    logic clear_hit_s0;
    logic [GROUP_W-1:0] set_mask_s0;
    logic [GROUP_W-1:0] clear_mask_s0;

    assign set_hit_s0 = ingest_pend_set_en && (set_group_s0 == GROUP_IDX_W'(group));
    assign clear_hit_s0 = walk_pend_clear_en && (clear_group_s0 == GROUP_IDX_W'(group));
    assign set_mask_s0 = set_hit_s0 ? GROUP_W'(1) << set_bit_s0 : '0;
    assign clear_mask_s0 = clear_hit_s0 ? GROUP_W'(1) << clear_bit_s0 : '0;

    assign group_load_s0[group] = ctl_pend_clear_all || set_hit_s0 || clear_hit_s0;
    assign group_next_s0[group] = ctl_pend_clear_all ? '0 :
        (pend_s1[group] | set_mask_s0) & ~clear_mask_s0;

    always_ff @(posedge gclk or negedge rst_n) begin
      if (!rst_n) begin
        pend_s1[group] <= '0;
      end else if (group_load_s0[group]) begin
        pend_s1[group] <= group_next_s0[group];
      end
    end
  end

  assign pend_walk_pending = pend_s1;

  hrl_pend_enc #(
      .NUM_GROUPS(NUM_GROUPS),
      .GROUP_W   (GROUP_W)
  ) u_enc (
      .clk            (gclk),
      .rst_n          (rst_n),
      .pend_group_load(group_load_s0),
      .pend_bits      (pend_s1),
      .enc_cand_valid (pend_walk_cand_valid),
      .enc_cand       (pend_walk_cand)
  );

endmodule
