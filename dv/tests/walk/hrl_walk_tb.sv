module hrl_walk_tb
  import hrl_pkg::*;
#(
    parameter build_e BUILD = BUILD_F,
    parameter int unsigned NUM_FRAMES = 300
);

  localparam int unsigned SETTLE_CYCLES = ENCODER_LATENCY + 1;
  localparam int unsigned MAX_FRAME_HITS = (MAX_HITS < 96) ? MAX_HITS : 96;
  localparam longint unsigned CYCLE_LIMIT = 64'(NUM_FRAMES) * (64'(MAX_FRAME_HITS) * 5 + 200)
      + 64'(MAX_HITS) * 10;
  localparam int unsigned IDLE_LIMIT = 400;

  // random source
  int unsigned seed = 1;
  int unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic logic [127:0] rand_bits();
    return {rand32(), rand32(), rand32(), rand32()};
  endfunction

  function automatic int range(input int low, input int high);
    return low + int'(rand32() % (high - low + 1));
  endfunction

  // expected visit of one hit
  typedef struct packed {
    logic [HIT_W-1:0] hit;
    logic             entry;
    side_e            side;
    logic             end_first;
    logic             second_follows;
    logic             end_cluster;
  } visit_t;

  class frame_c;
    frame_desc_t  desc;
    int           channel      [$];
    int           bin          [$];
    bit           collision    [$];
    hit_row_t     row          [$];
    payload_ptr_t ptr          [$];
    visit_t       visits       [$];
    int           fill_delay;
    int           settle_extra;
    int           returns_lost;
  endclass

  frame_c frames[$];

  // spec walk order
  function automatic int cell_key(input int channel, input int bin);
    return channel * NUM_BINS + bin;
  endfunction

  function automatic int pending_neighbor(input frame_c frame, const ref int owner[int],
                                          const ref bit pending[], input int hit, input int rank);
    int channel_step[6] = '{1, 1, 1, -1, -1, -1};
    int bin_step[6] = '{0, -1, 1, 0, -1, 1};
    int found = 0;
    for (int index = 0; index < 6; index++) begin
      int channel = frame.channel[hit] + channel_step[index];
      int bin = frame.bin[hit] + bin_step[index];
      if (channel < 0 || channel >= NUM_CHANNELS || bin < 0 || bin >= NUM_BINS) continue;
      if (!owner.exists(cell_key(channel, bin))) continue;
      if (!pending[owner[cell_key(channel, bin)]]) continue;
      found++;
      if (found == rank) return cell_key(channel, bin);
    end
    return -1;
  endfunction

  function automatic void model_walk(input frame_c frame);
    int owner[int];
    bit pending[];
    int count = frame.channel.size();
    int left = count;
    pending = new[count];
    for (int hit = 0; hit < count; hit++) begin
      pending[hit] = 1'b1;
      if (!frame.collision[hit]) owner[cell_key(frame.channel[hit], frame.bin[hit])] = hit;
    end

    while (left > 0) begin
      int entry = count - 1;
      int return_key;
      int step;
      int first[$];
      int second[$];
      while (!pending[entry]) entry--;
      pending[entry] = 1'b0;
      left--;
      first.push_back(entry);

      if (!frame.collision[entry]) begin
        return_key = pending_neighbor(frame, owner, pending, entry, 2);
        step = pending_neighbor(frame, owner, pending, entry, 1);
        while (step >= 0) begin
          pending[owner[step]] = 1'b0;
          left--;
          first.push_back(owner[step]);
          step = pending_neighbor(frame, owner, pending, first[$], 1);
        end
        if (return_key >= 0 && pending[owner[return_key]]) begin
          pending[owner[return_key]] = 1'b0;
          left--;
          second.push_back(owner[return_key]);
          step = pending_neighbor(frame, owner, pending, second[$], 1);
          while (step >= 0) begin
            pending[owner[step]] = 1'b0;
            left--;
            second.push_back(owner[step]);
            step = pending_neighbor(frame, owner, pending, second[$], 1);
          end
        end else if (return_key >= 0) begin
          frame.returns_lost++;
        end
      end

      foreach (first[index]) begin
        visit_t visit;
        visit.hit = HIT_W'(first[index]);
        visit.entry = index == 0;
        visit.side = SIDE_FIRST;
        visit.end_first = index == first.size() - 1;
        visit.second_follows = visit.end_first && second.size() != 0;
        visit.end_cluster = visit.end_first && second.size() == 0;
        frame.visits.push_back(visit);
      end
      foreach (second[index]) begin
        visit_t visit;
        visit.hit = HIT_W'(second[index]);
        visit.entry = 1'b0;
        visit.side = SIDE_SECOND;
        visit.end_first = 1'b0;
        visit.second_follows = 1'b0;
        visit.end_cluster = index == second.size() - 1;
        frame.visits.push_back(visit);
      end
    end
  endfunction

  // random frames: scattered hits, tracks and repeated cells, often at the edges
  function automatic frame_c make_frame(input int number);
    frame_c frame = new();
    int pick = range(0, 99);
    int count;
    int width;
    int height;
    int channel_base;
    int bin_base;
    int taken[int];
    int channel_pick;
    int bin_pick;
    int order[$];
    bit corners;

    if (pick < 8) count = 0;
    else if (pick < 20) count = range(1, 3);
    else if (pick < 70) count = range(2, MAX_FRAME_HITS / 4);
    else count = range(MAX_FRAME_HITS / 4, MAX_FRAME_HITS);

    height = range(2, (NUM_BINS < 8) ? NUM_BINS : 8);
    width  = (count * range(2, 6) + height - 1) / height;
    if (width < 2) width = 2;
    if (width > NUM_CHANNELS) width = NUM_CHANNELS;
    channel_pick = range(0, 3);
    if (channel_pick == 0) channel_base = 0;
    else if (channel_pick == 1) channel_base = NUM_CHANNELS - width;
    else channel_base = range(0, NUM_CHANNELS - width);
    bin_pick = range(0, 3);
    if (bin_pick == 0) bin_base = 0;
    else if (bin_pick == 1) bin_base = NUM_BINS - height;
    else bin_base = range(0, NUM_BINS - height);

    corners = range(0, 99) < 15;

    for (int hit = 0; hit < count; hit++) begin
      int channel;
      int bin;
      if (corners) begin
        channel = range(0, 3);
        bin = range(0, 3);
        if (channel >= 2) channel = NUM_CHANNELS - 4 + channel;
        if (bin >= 2) bin = NUM_BINS - 4 + bin;
      end else if (hit > 0 && range(0, 99) < 6) begin
        int earlier = range(0, hit - 1);
        channel = frame.channel[earlier];
        bin = frame.bin[earlier];
      end else if (hit > 0 && range(0, 99) < 60) begin
        channel = frame.channel[hit-1] + ((range(0, 3) == 0) ? -1 : 1);
        bin = frame.bin[hit-1] + range(-1, 1);
        if (channel < channel_base) channel = channel_base + 1;
        if (channel >= channel_base + width) channel = channel_base + width - 2;
        if (bin < bin_base) bin = bin_base;
        if (bin >= bin_base + height) bin = bin_base + height - 1;
      end else begin
        channel = channel_base + range(0, width - 1);
        bin = bin_base + range(0, height - 1);
      end
      frame.channel.push_back(channel);
      frame.bin.push_back(bin);
      frame.collision.push_back(taken.exists(cell_key(channel, bin)));
      taken[cell_key(channel, bin)] = 1;
    end

    // a full frame filling the top bins, hit numbers shuffled or in cell order
    if (number < 2) begin
      frame.channel.delete();
      frame.bin.delete();
      frame.collision.delete();
      for (int place = 0; place < MAX_HITS; place++) order.push_back(place);
      if (number == 0) order.shuffle();
      foreach (order[hit]) begin
        frame.channel.push_back(order[hit] % NUM_CHANNELS);
        frame.bin.push_back(NUM_BINS - 1 - order[hit] / NUM_CHANNELS);
        frame.collision.push_back(1'b0);
      end
      count = MAX_HITS;
    end

    foreach (frame.channel[hit]) begin
      hit_row_t row;
      payload_ptr_t ptr;
      row.channel = CH_W'(frame.channel[hit]);
      row.bin = BIN_W'(frame.bin[hit]);
      row.collision = frame.collision[hit];
      row.charge = HIT_CHARGE_W'(rand32());
      row.peak = SAMPLE_W'(rand32());
      ptr.start = payload_addr_t'(rand32());
      ptr.words = HIT_WORDS_W'(rand32());
      frame.row.push_back(row);
      frame.ptr.push_back(ptr);
    end

    frame.desc = frame_desc_t'($bits(frame_desc_t)'(rand_bits()));
    frame.desc.ctx = number[0];
    frame.desc.hits = HIT_COUNT_W'(count);
    frame.desc.frame_seq = SEQ_W'(number);
    frame.fill_delay = (range(0, 3) == 0) ? range(0, 60) : 0;
    frame.settle_extra = (range(0, 3) == 0) ? range(0, 20) : 0;
    model_walk(frame);
    return frame;
  endfunction

  // design under test
  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;

  frame_desc_t                    ctl_walk_frame;
  logic                           ctl_walk_frame_valid;
  logic                           walk_ctl_frame_take;
  logic                           walk_ctl_release;
  logic                           walk_ctl_release_ctx;
  logic                           walk_ctl_active;
  cell_t                          store_cell_rdata      [  NUM_CTX] [NUM_BANKS];
  logic                           walk_store_cell_ctx;
  logic         [  NUM_BANKS-1:0] walk_store_cell_en;
  logic         [  NUM_BANKS-1:0] walk_store_cell_we;
  logic         [CELL_ADDR_W-1:0] walk_store_cell_addr  [NUM_BANKS];
  hit_row_t                       store_walk_row_rdata;
  payload_ptr_t                   hitbuf_walk_ptr_rdata;
  logic                           walk_store_row_en;
  logic                           walk_store_row_ctx;
  logic         [      HIT_W-1:0] walk_store_row_addr;
  logic         [    NUM_CTX-1:0] walk_store_row_sel;
  bank_gate_t                     walk_store_bank_gate;
  logic         [   MAX_HITS-1:0] pend_walk_pending     [  NUM_CTX];
  logic         [    NUM_CTX-1:0] pend_walk_cand_valid;
  logic         [      HIT_W-1:0] pend_walk_cand        [  NUM_CTX];
  logic         [    NUM_CTX-1:0] walk_pend_clear_en;
  logic         [      HIT_W-1:0] walk_pend_clear_hit;
  logic                           walk_emit_frame_start;
  frame_desc_t                    walk_emit_frame;
  logic                           walk_emit_hit_valid;
  walk_hit_t                      walk_emit_hit;
  logic                           walk_emit_frame_end;

  hrl_walk #(
      .BUILD(BUILD)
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
      .hitbuf_walk_ptr_rdata(hitbuf_walk_ptr_rdata),
      .walk_store_row_en    (walk_store_row_en),
      .walk_store_row_ctx   (walk_store_row_ctx),
      .walk_store_row_addr  (walk_store_row_addr),
      .walk_store_row_sel   (walk_store_row_sel),
      .walk_store_bank_gate (walk_store_bank_gate),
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

  always #1 clk = ~clk;

  // context, pend and ctl models
  typedef enum int {
    CTX_FREE,
    CTX_SETTLE,
    CTX_READY,
    CTX_WALK
  } ctx_state_e;

  cell_t cell_mem[NUM_CTX][NUM_BANKS][CELL_DEPTH];
  hit_row_t row_mem[NUM_CTX][MAX_HITS];
  payload_ptr_t ptr_mem[NUM_CTX][MAX_HITS];
  logic [MAX_HITS-1:0] pend_delayed[NUM_CTX];
  ctx_state_e ctx_state[NUM_CTX];
  int settle_count[NUM_CTX];
  int fill_wait;
  bit walking;
  int fill_index;
  int walk_index;
  int emit_index;
  int visit_index;
  bit emit_open;
  longint unsigned cycle;
  longint unsigned take_cycle;
  longint unsigned last_event_cycle;
  int valid_cycles;
  int hits_total;
  int zero_gap_count;
  int clusters_total;
  int second_total;
  int collision_total;
  int returns_lost_total = 0;
  bit trace = $test$plusargs("trace");

  function automatic logic [HIT_W-1:0] highest(input logic [MAX_HITS-1:0] bits);
    for (int hit = MAX_HITS - 1; hit >= 0; hit--) begin
      if (bits[hit]) return HIT_W'(hit);
    end
    return '0;
  endfunction

  task automatic fail(input string reason);
    $display("FAIL walk seed %0d cycle %0d: %s", seed, cycle, reason);
    $fatal(1);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      ctl_walk_frame_valid <= 1'b0;
      pend_walk_cand_valid <= '0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        pend_walk_pending[ctx] <= '0;
        pend_delayed[ctx] <= '0;
        pend_walk_cand[ctx] <= '0;
        ctx_state[ctx] <= CTX_FREE;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          store_cell_rdata[ctx][bank] <= cell_t'($bits(cell_t)'(rand_bits()));
          for (int address = 0; address < CELL_DEPTH; address++) begin
            cell_mem[ctx][bank][address] <= '0;
          end
        end
        for (int hit = 0; hit < MAX_HITS; hit++) begin
          row_mem[ctx][hit] <= hit_row_t'($bits(hit_row_t)'(rand_bits()));
          ptr_mem[ctx][hit] <= payload_ptr_t'($bits(payload_ptr_t)'(rand_bits()));
        end
      end
      fill_wait <= 0;
      walking <= 1'b0;
      take_cycle <= 0;
      zero_gap_count <= 0;
      fill_index <= 0;
      walk_index <= 0;
      valid_cycles <= 0;
    end else begin
      automatic int next_walk = walk_index;
      automatic int released;
      automatic bit nonzero_take;
      automatic bit nonzero_release;
      cycle <= cycle + 1;

      if (trace) begin
        if (walk_ctl_frame_take)
          $display(
              "%0d take frame %0d ctx %0d hits %0d",
              cycle,
              walk_index,
              ctl_walk_frame.ctx,
              ctl_walk_frame.hits
          );
        if (walk_ctl_release) $display("%0d release ctx %0d", cycle, walk_ctl_release_ctx);
        if (walk_pend_clear_en != 0)
          $display("%0d visit ctx %b hit %0d", cycle, walk_pend_clear_en, walk_pend_clear_hit);
        if (walk_store_cell_en != 0)
          $display(
              "%0d cells ctx %0d en %b we %b",
              cycle,
              walk_store_cell_ctx,
              walk_store_cell_en,
              walk_store_cell_we
          );
      end

      // cell banks
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (walk_store_cell_en[bank]) begin
          if (ctx_state[walk_store_cell_ctx] != CTX_WALK
              && !(walk_ctl_frame_take && ctl_walk_frame.ctx == walk_store_cell_ctx))
            fail("cell access outside the walked context");
          if (walk_store_cell_we[bank]) begin
            cell_mem[walk_store_cell_ctx][bank][walk_store_cell_addr[bank]] <= '0;
            store_cell_rdata[walk_store_cell_ctx][bank] <= cell_t'($bits(cell_t)'(rand_bits()));
          end else begin
            store_cell_rdata[walk_store_cell_ctx][bank] <=
                cell_mem[walk_store_cell_ctx][bank][walk_store_cell_addr[bank]];
          end
        end
      end

      // hit table and pointer table
      if (walk_store_row_en) begin
        if (ctx_state[walk_store_row_ctx] == CTX_FREE || ctx_state[walk_store_row_ctx] == CTX_SETTLE)
          fail("hit table read of a context not ready");
        store_walk_row_rdata  <= row_mem[walk_store_row_ctx][walk_store_row_addr];
        hitbuf_walk_ptr_rdata <= ptr_mem[walk_store_row_ctx][walk_store_row_addr];
      end

      // pend registers and encoders, a change at edge t shows at edge t+2
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        pend_delayed[ctx] <= pend_walk_pending[ctx];
        pend_walk_cand_valid[ctx] <= pend_delayed[ctx] != '0;
        pend_walk_cand[ctx] <= highest(pend_delayed[ctx]);
        if (walk_pend_clear_en[ctx]) begin
          if (!pend_walk_pending[ctx][walk_pend_clear_hit]) fail("clear of a hit not pending");
          pend_walk_pending[ctx][walk_pend_clear_hit] <= 1'b0;
        end
      end

      // slots run from a take to the release of a frame with hits
      nonzero_take = walk_ctl_frame_take && frames[walk_index].desc.hits != 0;
      nonzero_release = walk_ctl_release && !(walk_ctl_frame_take && !nonzero_take);
      if (walk_ctl_active != (nonzero_take || (walking && !nonzero_release)))
        fail("walk_ctl_active outside the slots");
      if (nonzero_take) walking <= 1'b1;
      else if (nonzero_release) walking <= 1'b0;

      // take
      if (walk_ctl_frame_take) begin
        if (!ctl_walk_frame_valid) fail("take without a frame");
        if (ctx_state[frames[walk_index].desc.ctx] != CTX_READY)
          fail("take of a context not ready");
        ctx_state[frames[walk_index].desc.ctx] <= CTX_WALK;
        if (frames[walk_index].desc.hits != 0) begin
          take_cycle <= cycle;
          if (walk_ctl_release) zero_gap_count <= zero_gap_count + 1;
        end
        next_walk = walk_index + 1;
        walk_index <= next_walk;
      end

      // release
      if (walk_ctl_release) begin
        released = (walk_ctl_frame_take && frames[walk_index].desc.hits == 0)
            ? walk_index : walk_index - 1;
        if (walk_ctl_release_ctx != frames[released].desc.ctx) fail("release of the wrong context");
        if (frames[released].desc.hits != 0 && cycle - take_cycle != 64'(5 * frames[released].desc.hits))
          fail($sformatf(
               "release %0d cycles after take for %0d hits",
               cycle - take_cycle,
               frames[released].desc.hits
               ));
        if (pend_walk_pending[walk_ctl_release_ctx] != '0) fail("pend bits left at release");
        if (frames[released].desc.hits != 0 && ctl_walk_frame_valid && valid_cycles >= 3
            && ctl_walk_frame.hits != 0 && !walk_ctl_frame_take)
          fail("gap between walks although the next frame was ready");
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          for (int address = 0; address < CELL_DEPTH; address++) begin
            if (cell_mem[walk_ctl_release_ctx][bank][address].valid) fail("cell left at release");
          end
        end
        ctx_state[walk_ctl_release_ctx] <= CTX_FREE;
      end

      // fill the next frame into its free context
      if (fill_index < frames.size()) begin
        automatic frame_c frame = frames[fill_index];
        automatic int ctx = int'(frame.desc.ctx);
        if (ctx_state[ctx] == CTX_FREE && !(walk_ctl_release && int'(walk_ctl_release_ctx) == ctx)) begin
          if (fill_wait < frame.fill_delay) begin
            fill_wait <= fill_wait + 1;
          end else begin
            foreach (frame.channel[hit]) begin
              if (!frame.collision[hit]) begin
                cell_mem[ctx][cell_bank(CH_W'(frame.channel[hit]), BIN_W'(frame.bin[hit]))][
                    cell_addr(CH_W'(frame.channel[hit]), BIN_W'(frame.bin[hit]))] <=
                    '{valid: 1'b1, hit: HIT_W'(hit)};
              end
              row_mem[ctx][hit] <= frame.row[hit];
              ptr_mem[ctx][hit] <= frame.ptr[hit];
              pend_walk_pending[ctx][hit] <= 1'b1;
            end
            ctx_state[ctx] <= CTX_SETTLE;
            settle_count[ctx] <= SETTLE_CYCLES + frame.settle_extra;
            fill_wait <= 0;
            fill_index <= fill_index + 1;
          end
        end
      end

      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (ctx_state[ctx] == CTX_SETTLE) begin
          if (settle_count[ctx] <= 1) ctx_state[ctx] <= CTX_READY;
          settle_count[ctx] <= settle_count[ctx] - 1;
        end
      end

      // present the next frame in order, held until taken
      if (walk_ctl_frame_take) begin
        ctl_walk_frame_valid <= 1'b0;
        valid_cycles <= 0;
      end else if (ctl_walk_frame_valid) begin
        valid_cycles <= valid_cycles + 1;
      end else if (next_walk < fill_index && ctx_state[frames[next_walk].desc.ctx] == CTX_READY) begin
        ctl_walk_frame_valid <= 1'b1;
        ctl_walk_frame <= frames[next_walk].desc;
        valid_cycles <= 1;
      end

      if (cycle > CYCLE_LIMIT) fail("cycle limit");
      if (cycle - last_event_cycle > 64'(IDLE_LIMIT)) fail("no progress");
    end
  end

  // emit monitor
  always @(posedge clk) begin
    if (!rst_n) begin
      emit_index <= 0;
      visit_index <= 0;
      emit_open <= 1'b0;
      last_event_cycle <= 0;
      hits_total <= 0;
      clusters_total <= 0;
      second_total <= 0;
      collision_total <= 0;
    end else begin
      automatic int index = emit_index;
      automatic bit open = emit_open;
      automatic int visit_at = visit_index;

      if (walk_emit_frame_start) begin
        if (open) fail("frame start inside a frame");
        if (index >= frames.size()) fail("frame start past the last frame");
        if (walk_emit_frame != frames[index].desc)
          fail($sformatf(
               "frame %0d descriptor %h, expected %h", index, walk_emit_frame, frames[index].desc));
        open = 1'b1;
        visit_at = 0;
        last_event_cycle <= cycle;
      end

      if (walk_emit_hit_valid) begin
        automatic frame_c frame;
        automatic visit_t expected;
        automatic walk_hit_t seen = walk_emit_hit;
        automatic payload_ptr_t ptr;
        if (!open) fail("hit outside a frame");
        frame = frames[index];
        if (visit_at >= frame.visits.size()) fail("more hits than the frame holds");
        expected = frame.visits[visit_at];
        ptr = (BUILD == BUILD_F) ? frame.ptr[expected.hit] : '0;
        if (seen.hit != expected.hit || seen.entry != expected.entry || seen.side != expected.side
            || seen.end_first != expected.end_first || seen.second_follows != expected.second_follows
            || seen.end_cluster != expected.end_cluster)
          fail($sformatf(
               "frame %0d visit %0d: hit %0d e%0d s%0d ef%0d sf%0d ec%0d, expected hit %0d e%0d s%0d ef%0d sf%0d ec%0d",
               index,
               visit_at,
               seen.hit,
               seen.entry,
               seen.side,
               seen.end_first,
               seen.second_follows,
               seen.end_cluster,
               expected.hit,
               expected.entry,
               expected.side,
               expected.end_first,
               expected.second_follows,
               expected.end_cluster
               ));
        if (seen.channel != frame.row[expected.hit].channel || seen.bin != frame.row[expected.hit].bin
            || seen.collision != frame.row[expected.hit].collision
            || seen.charge != frame.row[expected.hit].charge
            || seen.peak != frame.row[expected.hit].peak || seen.ptr != ptr)
          fail($sformatf("frame %0d visit %0d: hit %0d fields differ", index, visit_at, seen.hit));
        visit_at++;
        hits_total <= hits_total + 1;
        if (expected.end_cluster) clusters_total <= clusters_total + 1;
        if (expected.second_follows) second_total <= second_total + 1;
        if (seen.collision) collision_total <= collision_total + 1;
        last_event_cycle <= cycle;
      end

      if (walk_emit_frame_end) begin
        if (!open) fail("frame end outside a frame");
        if (visit_at != frames[index].visits.size()) fail("frame end before its last hit");
        open = 1'b0;
        index++;
        last_event_cycle <= cycle;
      end

      emit_index  <= index;
      emit_open   <= open;
      visit_index <= visit_at;

      if (index == frames.size()) begin
        $display(
            "walk %s seed %0d: %0d frames, %0d hits, %0d clusters, %0d second sides, %0d collisions, %0d lost returns, %0d zero-gap takes, %0d cycles",
            BUILD.name(), seed, index, hits_total, clusters_total, second_total, collision_total,
            returns_lost_total, zero_gap_count, cycle);
        $display("PASS walk");
        $finish;
      end
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    rng_state = seed * 32'h9e37_79b9 + 32'h1234_5678;
    for (int number = 0; number < NUM_FRAMES; number++) begin
      frames.push_back(make_frame(number));
      returns_lost_total += frames[$].returns_lost;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
  end

endmodule
