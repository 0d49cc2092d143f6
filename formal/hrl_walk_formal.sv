module hrl_walk_formal
  import hrl_pkg::*;
#(
    parameter int unsigned FRAME_HITS_MAX = 4
) (
    input logic clk,
    input logic second_frame_go,
    input cell_t scrambled_cell,
    input hit_row_t scrambled_row
);

  localparam int unsigned ELAPSED_W = HIT_COUNT_W + 4;

  // reset in the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Both contexts hold a frame of arbitrary hits from the start. The registers
  // only hold their initial value, which the solver chooses.
  logic [HIT_COUNT_W-1:0] frame_hits [NUM_CTX];
  logic [       CH_W-1:0] hit_channel[NUM_CTX] [FRAME_HITS_MAX];
  logic [      BIN_W-1:0] hit_bin    [NUM_CTX] [FRAME_HITS_MAX];

  always_ff @(posedge clk) begin
    frame_hits  <= frame_hits;
    hit_channel <= hit_channel;
    hit_bin     <= hit_bin;
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      assume (frame_hits[ctx] <= HIT_COUNT_W'(FRAME_HITS_MAX));
    end
  end

  // table lookup, zero past the frame
  function automatic logic [CH_W-1:0] table_channel(input logic ctx, input logic [HIT_W-1:0] index);
    table_channel = '0;
    for (int hit = 0; hit < FRAME_HITS_MAX; hit++) begin
      if (index == HIT_W'(hit)) begin
        table_channel = hit_channel[ctx][hit];
      end
    end
  endfunction

  function automatic logic [BIN_W-1:0] table_bin(input logic ctx, input logic [HIT_W-1:0] index);
    table_bin = '0;
    for (int hit = 0; hit < FRAME_HITS_MAX; hit++) begin
      if (index == HIT_W'(hit)) begin
        table_bin = hit_bin[ctx][hit];
      end
    end
  endfunction

  // hit masks and collisions
  logic [MAX_HITS-1:0] committed[NUM_CTX];
  logic [MAX_HITS-1:0] collision[NUM_CTX];

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      committed[ctx] = '0;
      collision[ctx] = '0;
      for (int hit = 0; hit < FRAME_HITS_MAX; hit++) begin
        committed[ctx][hit] = HIT_COUNT_W'(hit) < frame_hits[ctx];
        for (int earlier = 0; earlier < hit; earlier++) begin
          if (hit_channel[ctx][earlier] == hit_channel[ctx][hit]
              && hit_bin[ctx][earlier] == hit_bin[ctx][hit]) begin
            collision[ctx][hit] = 1'b1;
          end
        end
      end
    end
  end

  // walk under test
  frame_desc_t                   ctl_walk_frame;
  logic                          ctl_walk_frame_valid;
  logic                          walk_ctl_frame_take;
  logic                          walk_ctl_release;
  logic                          walk_ctl_release_ctx;
  logic                          walk_ctl_active;
  cell_t                         store_cell_rdata      [  NUM_CTX] [NUM_BANKS];
  logic                          walk_store_cell_ctx;
  logic        [  NUM_BANKS-1:0] walk_store_cell_en;
  logic        [  NUM_BANKS-1:0] walk_store_cell_we;
  logic        [CELL_ADDR_W-1:0] walk_store_cell_addr  [NUM_BANKS];
  hit_row_t                      store_walk_row_rdata;
  logic                          walk_store_row_en;
  logic                          walk_store_row_ctx;
  logic        [      HIT_W-1:0] walk_store_row_addr;
  logic        [   MAX_HITS-1:0] pend_walk_pending     [  NUM_CTX];
  logic        [    NUM_CTX-1:0] pend_walk_cand_valid;
  logic        [      HIT_W-1:0] pend_walk_cand        [  NUM_CTX];
  logic        [    NUM_CTX-1:0] walk_pend_clear_en;
  logic        [      HIT_W-1:0] walk_pend_clear_hit;
  logic                          walk_emit_frame_start;
  frame_desc_t                   walk_emit_frame;
  logic                          walk_emit_hit_valid;
  walk_hit_t                     walk_emit_hit;
  logic                          walk_emit_frame_end;

  hrl_walk #(
      .BUILD(BUILD_F)
  ) u_walk (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_walk_frame       (ctl_walk_frame),
      .ctl_walk_frame_valid (ctl_walk_frame_valid),
      .walk_ctl_frame_take  (walk_ctl_frame_take),
      .walk_ctl_release     (walk_ctl_release),
      .walk_ctl_release_ctx (walk_ctl_release_ctx),
      .walk_ctl_active      (walk_ctl_active),
      .store_cell_rdata     (store_cell_rdata),
      .walk_store_cell_ctx  (walk_store_cell_ctx),
      .walk_store_cell_en   (walk_store_cell_en),
      .walk_store_cell_we   (walk_store_cell_we),
      .walk_store_cell_addr (walk_store_cell_addr),
      .store_walk_row_rdata (store_walk_row_rdata),
      .hitbuf_walk_ptr_rdata('0),
      .walk_store_row_en    (walk_store_row_en),
      .walk_store_row_ctx   (walk_store_row_ctx),
      .walk_store_row_addr  (walk_store_row_addr),
      .pend_walk_pending    (pend_walk_pending),
      .pend_walk_cand_valid (pend_walk_cand_valid),
      .pend_walk_cand       (pend_walk_cand),
      .walk_pend_clear_en   (walk_pend_clear_en),
      .walk_pend_clear_hit  (walk_pend_clear_hit),
      .walk_emit_frame_start(walk_emit_frame_start),
      .walk_emit_frame      (walk_emit_frame),
      .walk_emit_hit_valid  (walk_emit_hit_valid),
      .walk_emit_hit        (walk_emit_hit),
      .walk_emit_frame_end  (walk_emit_frame_end)
  );

  // cell banks: a cell shows its owner until the walk clears it
  logic [MAX_HITS-1:0] cleared[NUM_CTX];
  logic [CH_W-1:0] access_channel[NUM_BANKS];
  logic [BIN_W-1:0] access_bin[NUM_BANKS];
  cell_t owner[NUM_BANKS];
  logic [MAX_HITS-1:0] clear_mask;

  always_comb begin
    clear_mask = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      access_channel[bank] = {walk_store_cell_addr[bank][CELL_ADDR_W-1-:CH_W-1], bank[BANK_W-1]};
      access_bin[bank] = {walk_store_cell_addr[bank][BIN_W-3:0], bank[1:0]};
      owner[bank] = '0;
      for (int hit = 0; hit < FRAME_HITS_MAX; hit++) begin
        if (committed[walk_store_cell_ctx][hit] && !collision[walk_store_cell_ctx][hit]
            && hit_channel[walk_store_cell_ctx][hit] == access_channel[bank]
            && hit_bin[walk_store_cell_ctx][hit] == access_bin[bank]
            && !cleared[walk_store_cell_ctx][hit]) begin
          owner[bank] = '{valid: 1'b1, hit: HIT_W'(hit)};
        end
      end
      if (walk_store_cell_en[bank] && walk_store_cell_we[bank] && owner[bank].valid) begin
        clear_mask[owner[bank].hit] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        cleared[ctx] <= '0;
      end
    end else begin
      cleared[walk_store_cell_ctx] <= cleared[walk_store_cell_ctx] | clear_mask;
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (walk_store_cell_en[bank]) begin
        store_cell_rdata[walk_store_cell_ctx][bank] <=
            walk_store_cell_we[bank] ? scrambled_cell : owner[bank];
      end
    end
  end

  // hit table, the peak carries the hit number
  always_ff @(posedge clk) begin
    if (walk_store_row_en) begin
      if (committed[walk_store_row_ctx][walk_store_row_addr]) begin
        store_walk_row_rdata <= '0;
        store_walk_row_rdata.channel <= table_channel(walk_store_row_ctx, walk_store_row_addr);
        store_walk_row_rdata.bin <= table_bin(walk_store_row_ctx, walk_store_row_addr);
        store_walk_row_rdata.collision <= collision[walk_store_row_ctx][walk_store_row_addr];
        store_walk_row_rdata.peak <= SAMPLE_W'(walk_store_row_addr);
      end else begin
        store_walk_row_rdata <= scrambled_row;
      end
    end
  end

  // pend registers and encoders, a clear at edge t shows in the candidate at edge t+2
  logic [MAX_HITS-1:0] pend_delayed[NUM_CTX];

  function automatic logic [HIT_W-1:0] highest(input logic [MAX_HITS-1:0] bits);
    highest = '0;
    for (int hit = 0; hit < MAX_HITS; hit++) begin
      if (bits[hit]) begin
        highest = HIT_W'(hit);
      end
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        pend_walk_pending[ctx] <= committed[ctx];
        pend_delayed[ctx] <= committed[ctx];
        pend_walk_cand_valid[ctx] <= committed[ctx] != '0;
        pend_walk_cand[ctx] <= highest(committed[ctx]);
      end
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (walk_pend_clear_en[ctx]) begin
          pend_walk_pending[ctx][walk_pend_clear_hit] <= 1'b0;
        end
        pend_delayed[ctx] <= pend_walk_pending[ctx];
        pend_walk_cand_valid[ctx] <= pend_delayed[ctx] != '0;
        pend_walk_cand[ctx] <= highest(pend_delayed[ctx]);
      end
    end
  end

  // Frame 0 in context 0, then frame 1 in context 1 whenever the solver lets it
  // come. Both encoders start settled, so frame 0 is ready at once.
  logic [1:0] frames_taken;
  logic second_frame_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_taken <= '0;
      second_frame_open <= 1'b0;
    end else begin
      if (second_frame_go) begin
        second_frame_open <= 1'b1;
      end
      if (walk_ctl_frame_take) begin
        frames_taken <= frames_taken + 2'd1;
      end
    end
  end

  assign ctl_walk_frame_valid = frames_taken == 2'd0 || (frames_taken == 2'd1 && second_frame_open);

  always_comb begin
    ctl_walk_frame = '0;
    ctl_walk_frame.ctx = frames_taken[0];
    ctl_walk_frame.ebuf = frames_taken[0];
    ctl_walk_frame.hits = frame_hits[frames_taken[0]];
  end

  // frame being walked
  logic                   walking;
  logic                   walk_ctx;
  logic [HIT_COUNT_W-1:0] walk_hits;
  logic [  ELAPSED_W-1:0] elapsed;
  logic                   zero_take;
  logic                   walk_ctx_now;
  logic                   walking_now;

  assign zero_take = walk_ctl_frame_take && ctl_walk_frame.hits == '0;
  assign walk_ctx_now = walk_ctl_frame_take ? ctl_walk_frame.ctx : walk_ctx;
  assign walking_now = (walk_ctl_frame_take && !zero_take) || walking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking   <= 1'b0;
      walk_ctx  <= 1'b0;
      walk_hits <= '0;
      elapsed   <= '0;
    end else if (walk_ctl_frame_take && !zero_take) begin
      walking   <= 1'b1;
      walk_ctx  <= ctl_walk_frame.ctx;
      walk_hits <= ctl_walk_frame.hits;
      elapsed   <= ELAPSED_W'(1);
    end else begin
      if (walk_ctl_release) begin
        walking <= 1'b0;
      end
      elapsed <= elapsed + ELAPSED_W'(1);
    end
  end

  // hits seen by emit
  logic                emit_ctx;
  logic [MAX_HITS-1:0] emitted;
  logic [    CH_W-1:0] last_channel;
  logic [   BIN_W-1:0] last_bin;
  logic [    CH_W-1:0] entry_channel;
  logic [   BIN_W-1:0] entry_bin;
  logic                last_second_follows;
  logic [    CH_W-1:0] true_channel;
  logic [   BIN_W-1:0] true_bin;
  logic [    CH_W-1:0] link_channel;
  logic [   BIN_W-1:0] link_bin;
  logic [MAX_HITS-1:0] hit_mask;
  logic [MAX_HITS-1:0] above_mask;
  logic                channel_adjacent;
  logic                bin_adjacent;

  assign true_channel = table_channel(emit_ctx, walk_emit_hit.hit);
  assign true_bin = table_bin(emit_ctx, walk_emit_hit.hit);
  assign link_channel = last_second_follows ? entry_channel : last_channel;
  assign link_bin = last_second_follows ? entry_bin : last_bin;
  assign hit_mask = MAX_HITS'(1) << walk_emit_hit.hit;
  assign above_mask = ~((hit_mask << 1) - MAX_HITS'(1));
  // one bit wider, so that the edges do not wrap
  assign channel_adjacent = {1'b0, true_channel} == {1'b0, link_channel} + (CH_W + 1)'(1)
      || {1'b0, link_channel} == {1'b0, true_channel} + (CH_W + 1)'(1);
  assign bin_adjacent = true_bin == link_bin
      || {1'b0, true_bin} == {1'b0, link_bin} + (BIN_W + 1)'(1)
      || {1'b0, link_bin} == {1'b0, true_bin} + (BIN_W + 1)'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_ctx <= 1'b0;
      emitted <= '0;
      last_second_follows <= 1'b0;
      last_channel <= '0;
      last_bin <= '0;
      entry_channel <= '0;
      entry_bin <= '0;
    end else if (walk_emit_frame_start) begin
      emit_ctx <= walk_emit_frame.ctx;
      emitted  <= '0;
    end else if (walk_emit_hit_valid) begin
      emitted <= emitted | hit_mask;
      last_second_follows <= walk_emit_hit.second_follows;
      last_channel <= true_channel;
      last_bin <= true_bin;
      if (walk_emit_hit.entry) begin
        entry_channel <= true_channel;
        entry_bin <= true_bin;
      end
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // contexts never mix
      if (walk_store_cell_en != '0) begin
        assert (walking_now && walk_store_cell_ctx == walk_ctx_now);
      end
      if (walk_pend_clear_en != '0) begin
        assert (walking_now && walk_pend_clear_en == NUM_CTX'(1) << walk_ctx_now);
        assert (pend_walk_pending[walk_ctx_now][walk_pend_clear_hit]);
      end
      if (walk_store_row_en) begin
        assert ((walking_now && walk_store_row_ctx == walk_ctx_now)
                || (ctl_walk_frame_valid && walk_store_row_ctx == ctl_walk_frame.ctx));
      end

      // the walk clears the cell of the hit it visits and no other
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (walk_store_cell_en[bank] && walk_store_cell_we[bank]) begin
          assert (owner[bank].valid && owner[bank].hit == walk_pend_clear_hit
                  && walk_pend_clear_en != '0);
        end
      end

      // release exactly 5n cycles after the take, with the context empty
      if (walk_ctl_release && !zero_take) begin
        assert (walking && elapsed == ELAPSED_W'(WALK_SLOT_CYCLES) * ELAPSED_W'(walk_hits));
        assert (walk_ctl_release_ctx == walk_ctx);
        assert (pend_walk_pending[walk_ctx] == '0);
        assert ((committed[walk_ctx] & ~collision[walk_ctx] & ~cleared[walk_ctx]) == '0);
      end
      if (walking && elapsed == ELAPSED_W'(WALK_SLOT_CYCLES) * ELAPSED_W'(walk_hits)) begin
        assert (walk_ctl_release);
      end
      if (zero_take) begin
        assert (walk_ctl_release && walk_ctl_release_ctx == ctl_walk_frame.ctx);
      end

      // every hit of the frame leaves once, from its own context
      if (walk_emit_hit_valid) begin
        assert (committed[emit_ctx][walk_emit_hit.hit]);
        assert ((emitted & hit_mask) == '0);
        assert (walk_emit_hit.channel == true_channel && walk_emit_hit.bin == true_bin);
        assert (walk_emit_hit.collision == collision[emit_ctx][walk_emit_hit.hit]);
        assert (walk_emit_hit.peak == SAMPLE_W'(walk_emit_hit.hit));
      end
      if (walk_emit_frame_end) begin
        assert ((walk_emit_frame_start ? '0 : emitted) == committed[walk_emit_frame.ctx]);
      end

      // entries in falling hit number, cluster hits next to each other
      if (walk_emit_hit_valid && walk_emit_hit.entry) begin
        assert ((committed[emit_ctx] & ~emitted & above_mask) == '0);
      end
      if (walk_emit_hit_valid && !walk_emit_hit.entry) begin
        assert (channel_adjacent && bin_adjacent);
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      cover (walk_ctl_release && walk_ctl_frame_take && !zero_take);
      cover (walk_emit_hit_valid && walk_emit_hit.side == SIDE_SECOND && walk_emit_hit.end_cluster);
      cover (walk_ctl_release && walk_ctl_release_ctx && walk_hits >= HIT_COUNT_W'(3));
    end
  end

endmodule
