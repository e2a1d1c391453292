// Pool unit testbench

module pbd_pool_tb;
  import pbd_pkg::*;

  localparam int unsigned FIRST_TICK = 32'hFFFF_0000;
  localparam int LEAD_TICKS = 300;
  localparam int QUARANTINE_CYCLES = 200;
  localparam int HISTORY_SAMPLES = 2 * SEARCH_SYMBOLS + FILTER_HISTORY_SAMPLES;
  localparam int TAIL_SAMPLES = 2 * SEARCH_SYMBOLS + FILTER_TAIL_SAMPLES;
  localparam int PORTS = 3;
  localparam int TABLE_W = CTX_W + 4;
  localparam int OPEN_WORD_MIN_K = 6;
  localparam int OPEN_WORD_SAMPLES = 136;
  localparam int OPEN_NOTICE_LIMIT = 40;

  typedef enum int {
    EXPECT_NONE,
    EXPECT_OVER_CAPACITY,
    EXPECT_OVERRUN,
    EXPECT_ABORT
  } expect_e;

  typedef struct {
    int carrier;
    int rate_k;
    int unsigned start_time;
    int total_symbols;
    int uw_length;
    bit no_detect;
    bit hold;
    expect_e expect_kind;
    int race_delay;
    int walk_delay;
    bit early_release;
    bit behind_busy;
    int open_race_delay;
    bit open_walk;
  } plan_t;

  typedef struct {
    bit live;
    int plan;
    int carrier;
    int rate_k;
    int unsigned window_start;
    int sample_count;
    int uw_length;
    int total_words;
    int window_words;
    int delivered;
    bit notice;
    bit pool_ended;
    int fill_samples;
    int unsigned delivered_cycle;
    bit complete;
    bit aborted_seen;
    int released_below;
    bit release_now;
    int gen;
  } record_t;

  typedef struct {
    int ctx;
    int word;
    int known;
    bit [POOL_DATA_W-1:0] data;
    int unsigned issued;
  } read_t;

  typedef struct {
    int carrier;
    int unsigned stamp;
  } source_t;

  // Clock, reset and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b1;

  logic burst_valid = 1'b0;
  burst_t burst = '0;
  logic sample_valid = 1'b0;
  logic sample_ready;
  stamped_sample_t sample = '0;
  logic window_valid;
  logic window_ready = 1'b0;
  ctx_t window;
  logic fill_valid;
  logic fill_ready = 1'b0;
  pool_fill_t fill;
  logic read_valid[PORTS];
  logic read_ready[PORTS];
  pool_read_t read_request[PORTS];
  logic data_valid[PORTS];
  logic [POOL_DATA_W-1:0] data[PORTS];
  logic release_valid[2];
  logic release_ready[2];
  pool_release_t release_request[2];
  logic [NUM_CONTEXTS-1:0] aborted;
  logic [NUM_CONTEXTS-1:0] pool_open;
  logic [NUM_CONTEXTS-1:0] cleared;
  logic outcome_valid;
  logic outcome_ready = 1'b0;
  outcome_t outcome;
  logic [PAGE_W:0] pages_in_use;
  logic idle;

  always #5 clk = ~clk;

  pbd_pool u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_enable           (enable),
      .i_burst_valid      (burst_valid),
      .i_burst            (burst),
      .i_sample_valid     (sample_valid),
      .o_sample_ready     (sample_ready),
      .i_sample           (sample),
      .o_window_valid     (window_valid),
      .i_window_ready     (window_ready),
      .o_window           (window),
      .o_fill_valid       (fill_valid),
      .i_fill_ready       (fill_ready),
      .o_fill             (fill),
      .i_det_read_valid   (read_valid[0]),
      .o_det_read_ready   (read_ready[0]),
      .i_det_read         (read_request[0]),
      .o_det_data_valid   (data_valid[0]),
      .o_det_data         (data[0]),
      .i_coarse_read_valid(read_valid[1]),
      .o_coarse_read_ready(read_ready[1]),
      .i_coarse_read      (read_request[1]),
      .o_coarse_data_valid(data_valid[1]),
      .o_coarse_data      (data[1]),
      .i_dp_read_valid    (read_valid[2]),
      .o_dp_read_ready    (read_ready[2]),
      .i_dp_read          (read_request[2]),
      .o_dp_data_valid    (data_valid[2]),
      .o_dp_data          (data[2]),
      .i_det_release_valid(release_valid[0]),
      .o_det_release_ready(release_ready[0]),
      .i_det_release      (release_request[0]),
      .i_dp_release_valid (release_valid[1]),
      .o_dp_release_ready (release_ready[1]),
      .i_dp_release       (release_request[1]),
      .o_aborted          (aborted),
      .o_open             (pool_open),
      .o_cleared          (cleared),
      .o_outcome_valid    (outcome_valid),
      .i_outcome_ready    (outcome_ready),
      .o_outcome          (outcome),
      .o_pages_in_use     (pages_in_use),
      .o_idle             (idle),
      .i_debug_context    (5'd0)
  );

  // Test state
  string test_name;
  int errors = 0;
  int epoch = 0;
  int unsigned cycle = 0;
  int unsigned now = FIRST_TICK;
  int carrier_rate[NUM_CARRIERS];
  int gap_percent = 10;
  int sample_gap_percent = 2;
  int busy_percent = 20;
  int peak_pages = 0;
  int reads_checked = 0;
  int bursts_done = 0;
  int late_fills = 0;
  int min_read_latency = 1000000;
  int datapath_lag = 0;
  int seed = 0;
  bit sources_on = 1'b1;
  int quarantine_cycles = QUARANTINE_CYCLES;
  bit reuse_first = 1'b0;
  bit hold_fill = 1'b0;
  bit watch_ready = 1'b0;
  int ready_low = 0;
  int first_ready_low = -1;
  int peak_source_queue = 0;
  int peak_waiting_words = 0;
  bit watch_open = 1'b0;
  int open_fills = 0;
  int open_reads = 0;
  int open_races_met = 0;
  int busy_plans[$];

  plan_t plans[$];
  int plan_ctx[$];
  int plan_outcome[$];
  record_t record[NUM_CONTEXTS];
  int outstanding[NUM_CONTEXTS];
  int free_contexts[$];
  int quarantine_until[NUM_CONTEXTS];
  int allocations[NUM_CONTEXTS];

  source_t source_queue[$];
  read_t read_pending[PORTS][$];
  read_t read_issued[PORTS][$];
  pool_release_t release_pending[2][$];
  int release_accepted[2];
  bit read_taken[PORTS];
  bit release_taken[2];
  bit sample_taken;

  bit first_cycle_burst = 1'b0;
  burst_t first_cycle_value;
  int table_pages[NUM_CONTEXTS][$];
  int page_owner[NUM_PAGES];
  int write_page;

  // Sample values are a hash of carrier and stamp, so any word can be predicted
  function automatic bit [2*SAMPLE_W-1:0] sample_value(int carrier, int unsigned stamp);
    int unsigned h;
    h = stamp * 32'h9E37_79B1 ^ (carrier * 32'h85EB_CA6B);
    h = h ^ (h >> 15);
    return h[23:0];
  endfunction

  function automatic bit [POOL_DATA_W-1:0] expected_word(int ctx, int word);
    bit [POOL_DATA_W-1:0] value = '0;
    for (int j = 0; j < SAMPLES_PER_WORD; j++) begin
      int s = 4 * word + j;
      if (s < record[ctx].sample_count) begin
        value[j*2*SAMPLE_W+:2*SAMPLE_W] =
            sample_value(record[ctx].carrier, record[ctx].window_start + (s << record[ctx].rate_k));
      end
    end
    return value;
  endfunction

  task automatic tick();
    @(posedge clk);
  endtask

  // Build the burst plans
  function automatic int burst_ticks(int total_symbols, int rate_k);
    return (total_symbols - 1) << (rate_k + 1);
  endfunction

  task automatic add_plan(int carrier, int unsigned start_time, int total_symbols, int uw_length,
                          bit no_detect = 0, bit hold = 0, expect_e expect_kind = EXPECT_NONE);
    plan_t p;
    p.carrier = carrier;
    p.rate_k = carrier_rate[carrier];
    p.start_time = start_time;
    p.total_symbols = total_symbols;
    p.uw_length = uw_length;
    p.no_detect = no_detect;
    p.hold = hold;
    p.expect_kind = expect_kind;
    p.race_delay = -1;
    p.walk_delay = -1;
    p.early_release = 0;
    p.behind_busy = 0;
    p.open_race_delay = -1;
    p.open_walk = 0;
    plans.push_back(p);
    plan_ctx.push_back(-1);
    plan_outcome.push_back(-1);
  endtask

  // Next start on a carrier: gap_symbols after the previous burst's last symbol
  function automatic int unsigned next_start(int plan_index, int gap_symbols);
    plan_t p = plans[plan_index];
    return p.start_time + burst_ticks(p.total_symbols, p.rate_k) + (gap_symbols << (p.rate_k + 1));
  endfunction

  function automatic int unsigned grid_start(int carrier, int unsigned offset);
    int unsigned step = 1 << (carrier_rate[carrier] + 1);
    int unsigned shifted = offset + (HISTORY_SAMPLES << carrier_rate[carrier]);
    return FIRST_TICK + ((shifted + step - 1) / step) * step;
  endfunction

  // Add a chain of 128-symbol bursts of one carrier, each one symbol after the previous
  task automatic add_chain(int carrier, int unsigned start_time, int length);
    int last;
    add_plan(carrier, start_time, 128, 96);
    last = plans.size() - 1;
    for (int i = 1; i < length; i++) begin
      add_plan(carrier, next_start(last, 1), 128, 96);
      last = plans.size() - 1;
    end
  endtask

  // Broadcast one burst
  task automatic open_burst(int plan_index, bit immediate = 0);
    plan_t p = plans[plan_index];
    burst_t b = '0;
    int ctx;
    int unsigned end_time;
    int e = epoch;
    // Take a context only once the pool has closed it, as the time plan does
    while (free_contexts.size() == 0 || int'(cycle) < quarantine_until[free_contexts[0]] ||
           pool_open[free_contexts[0]]) begin
      tick();
      if (epoch != e) return;
    end
    ctx = free_contexts.pop_front();
    end_time = p.start_time + burst_ticks(p.total_symbols, p.rate_k);
    b.ctx = ctx_t'(ctx);
    b.carrier = carrier_t'(p.carrier);
    b.tag = 16'(plan_index * 7 + 3);
    b.desc_index = 32'(plan_index + 1000);
    b.rate_k = 3'(p.rate_k);
    b.start_time = p.start_time;
    b.window_start = p.start_time - (HISTORY_SAMPLES << p.rate_k);
    b.end_time = end_time;
    b.sample_end = end_time + (TAIL_SAMPLES << p.rate_k);
    b.sample_count = 16'(HISTORY_SAMPLES + 2 * (p.total_symbols - 1) + 1 + TAIL_SAMPLES);
    b.uw_length = 8'(p.uw_length);
    b.total_symbols = 16'(p.total_symbols);
    b.seq_number = 16'(plan_index);
    b.gen = gen_t'(allocations[ctx]);
    allocations[ctx]++;
    record[ctx] = '{default: 0};
    record[ctx].gen = int'(b.gen);
    record[ctx].live = 1;
    record[ctx].plan = plan_index;
    record[ctx].carrier = p.carrier;
    record[ctx].rate_k = p.rate_k;
    record[ctx].window_start = b.window_start;
    record[ctx].sample_count = b.sample_count;
    record[ctx].uw_length = p.uw_length;
    record[ctx].total_words = (b.sample_count + 3) / 4;
    record[ctx].window_words = (HISTORY_SAMPLES + 2 * SEARCH_SYMBOLS + 2 * p.uw_length +
                                FILTER_TAIL_SAMPLES) / 4 + 1;
    // A burst that ends inside its window gets its notice with its last word
    if (record[ctx].window_words > record[ctx].total_words) begin
      record[ctx].window_words = record[ctx].total_words;
    end
    outstanding[ctx] = 0;
    table_pages[ctx].delete();
    plan_ctx[plan_index] = ctx;
    if (int'(now - b.window_start) >= 0) begin
      $display("ERROR: plan %0d opened after its window start", plan_index);
      errors++;
    end
    if (!immediate) @(negedge clk);
    if (epoch != e) return;
    burst_valid <= 1'b1;
    burst <= b;
    @(negedge clk);
    burst_valid <= 1'b0;
    fork
      run_burst(ctx, epoch);
    join_none
  endtask

  // Consumer of one burst: detector, estimator, then datapath
  task automatic wait_reads(int ctx, int e);
    while (outstanding[ctx] != 0 && epoch == e) tick();
  endtask

  task automatic queue_read(int port, int ctx, int word, int known = SAMPLES_PER_WORD);
    read_pending[port].push_back('{ctx: ctx, word: word, known: known,
                                 data: expected_word(ctx, word), issued: 0});
    outstanding[ctx]++;
  endtask

  // Words that hold a stored sample
  function automatic int words_of(int samples);
    return (samples + SAMPLES_PER_WORD - 1) / SAMPLES_PER_WORD;
  endfunction

  // Compare an open word: the known samples exactly, each later one as zero or its value
  function automatic bit word_matches(read_t want, bit [POOL_DATA_W-1:0] got);
    for (int j = 0; j < SAMPLES_PER_WORD; j++) begin
      bit [2*SAMPLE_W-1:0] value;
      bit [2*SAMPLE_W-1:0] expected;
      value = got[j*2*SAMPLE_W+:2*SAMPLE_W];
      expected = want.data[j*2*SAMPLE_W+:2*SAMPLE_W];
      if (j < want.known) begin
        if (value != expected) return 0;
      end else if (value != '0 && value != expected) begin
        return 0;
      end
    end
    return 1;
  endfunction

  task automatic queue_release(int port, int ctx, int word_limit, bit release_all);
    pool_release_t r;
    int target;
    r.ctx = ctx_t'(ctx);
    r.word_limit = 16'(word_limit);
    r.release_all = release_all;
    release_pending[port].push_back(r);
    target = release_accepted[port] + release_pending[port].size();
  endtask

  task automatic release_and_wait(int port, int ctx, int word_limit, bit release_all, int e);
    int target;
    if (epoch != e) return;
    queue_release(port, ctx, word_limit, release_all);
    target = release_accepted[port] + release_pending[port].size();
    while (release_accepted[port] < target && epoch == e) tick();
  endtask

  // Close the burst as the first word of its next page enters the pool
  task automatic race_release(int ctx, int delay, int e);
    int boundary;
    boundary = ((record[ctx].delivered / 4 + 2) / PAGE_WORDS + 1) * PAGE_WORDS;
    if (4 * boundary + 3 >= record[ctx].sample_count) begin
      $display("ERROR: ctx %0d ends before word %0d", ctx, boundary);
      errors++;
    end
    while (record[ctx].delivered < 4 * boundary + 4 && record[ctx].live && epoch == e) tick();
    repeat (delay) tick();
    $display("ctx %0d: release all %0d cycles after word %0d was sent", ctx, delay, boundary);
    release_and_wait(0, ctx, 0, 1, e);
  endtask

  // Release past the written words again a given delay after a page's first word was sent
  task automatic walk_release(int ctx, int delay, int e);
    int boundary;
    int held;
    boundary = ((record[ctx].delivered / 4 + 2) / PAGE_WORDS + 1) * PAGE_WORDS;
    if (4 * boundary + 3 >= record[ctx].sample_count) begin
      $display("ERROR: ctx %0d ends before word %0d", ctx, boundary);
      errors++;
    end
    while (record[ctx].delivered < 4 * boundary + 4 && record[ctx].live && epoch == e) tick();
    repeat (delay) tick();
    $display("ctx %0d: release past the written words %0d cycles after word %0d was sent", ctx,
             delay, boundary);
    release_and_wait(0, ctx, 16'hFFFF, 0, e);

    // Check that only the page being filled is left
    while (u_dut.release_busy && epoch == e) tick();
    repeat (20) tick();
    held = 0;
    foreach (page_owner[i]) if (page_owner[i] == ctx) held++;
    if (held != 1) begin
      $display("ERROR: ctx %0d holds %0d pages after the release past word %0d, expected 1", ctx,
               held, boundary);
      errors++;
    end
  endtask

  // Close the burst around the next open-word write of a k = 6 window, one sample after the one
  // seen, so that the release meets that write in the open queue, the writer or the bank write
  task automatic open_race_release(int ctx, int delay, int e);
    while (!(u_dut.u_gather.open_push && int'(u_dut.u_gather.open_word.ctx) == ctx) &&
           record[ctx].live && epoch == e) begin
      tick();
    end
    repeat ((1 << record[ctx].rate_k) - 6 + delay) tick();
    $display("ctx %0d: release all %0d cycles into the next open-word write", ctx, delay);
    release_and_wait(0, ctx, 0, 1, e);
  endtask

  // Release past the stored samples while the last word is open, then wait for its closing write
  task automatic open_walk_release(int ctx, int e);
    int last_word_start;
    int held;
    last_word_start = ((record[ctx].sample_count - 1) / 4) * 4;
    while (!(record[ctx].fill_samples > last_word_start) && epoch == e) tick();
    if (record[ctx].complete) begin
      $display("ERROR: ctx %0d was complete before the release past its stored samples", ctx);
      errors++;
    end
    release_and_wait(0, ctx, 16'hFFFF, 0, e);
    while (u_dut.release_busy && epoch == e) tick();
    held = 0;
    foreach (page_owner[i]) if (page_owner[i] == ctx) held++;
    $display("ctx %0d: released past %0d of %0d samples, %0d page held", ctx,
             record[ctx].fill_samples, record[ctx].sample_count, held);
    if (held != 1) begin
      $display("ERROR: ctx %0d holds %0d pages with its last word open, expected 1", ctx, held);
      errors++;
    end
    while (!record[ctx].complete && epoch == e) tick();
  endtask

  // Let the held bursts release on the datapath port and wait until the engine walks the first
  // and holds the second, so a detector release queued next waits behind both
  task automatic release_busy_plans(int e);
    int target;
    target = release_accepted[1] + busy_plans.size();
    foreach (busy_plans[i]) record[plan_ctx[busy_plans[i]]].release_now = 1;
    while (release_accepted[1] < target && epoch == e) tick();
    $display("cycle %0d: %0d datapath releases in the engine", cycle, busy_plans.size());
  endtask

  task automatic finish_burst(int ctx, int e);
    if (epoch != e) return;
    record[ctx].live = 0;
    quarantine_until[ctx] = int'(cycle) + quarantine_cycles;
    if (reuse_first) free_contexts.push_front(ctx);
    else free_contexts.push_back(ctx);
    bursts_done++;
  endtask

  task automatic run_burst(int ctx, int e);
    plan_t p = plans[record[ctx].plan];
    int position;
    int last_word;

    // Released before its gather slot can have been loaded
    if (p.early_release) begin
      release_and_wait(0, ctx, 0, 1, e);
      $display("ctx %0d: released before its slot was loaded", ctx);
      finish_burst(ctx, e);
      return;
    end

    while (!record[ctx].notice && !record[ctx].pool_ended && epoch == e) tick();
    if (epoch != e) return;
    if (record[ctx].pool_ended) begin
      finish_burst(ctx, e);
      return;
    end

    // Detector reads the search window
    repeat ($urandom % 40) tick();
    if (epoch != e) return;
    for (int w = 0; w < record[ctx].window_words; w++) queue_read(0, ctx, w);
    wait_reads(ctx, e);
    if (epoch != e) return;
    if (p.no_detect) begin
      // A limit past the written words may free only the pages already filled
      release_and_wait(0, ctx, 16'hFFFF, 0, e);
      if (p.walk_delay >= 0) walk_release(ctx, p.walk_delay, e);
      if (p.behind_busy) release_busy_plans(e);
      if (p.open_walk) open_walk_release(ctx, e);
      if (p.race_delay >= 0) race_release(ctx, p.race_delay, e);
      else if (p.open_race_delay >= 0) open_race_release(ctx, p.open_race_delay, e);
      else release_and_wait(0, ctx, 0, 1, e);
      finish_burst(ctx, e);
      return;
    end

    // Estimator re-reads the unique word
    last_word = (HISTORY_SAMPLES + 2 * p.uw_length) / 4;
    for (int w = HISTORY_SAMPLES / 4; w <= last_word; w++) queue_read(1, ctx, w);
    wait_reads(ctx, e);
    if (epoch != e) return;

    // Datapath consumes chunks as they fill and releases behind itself
    repeat (datapath_lag) tick();
    position = 0;
    while (position < record[ctx].total_words && !aborted[ctx] && epoch == e) begin
      int upto;
      while (words_of(record[ctx].fill_samples) <= position && !aborted[ctx] && epoch == e) tick();
      if (aborted[ctx] || epoch != e) break;
      upto = words_of(record[ctx].fill_samples);
      if (upto > position + 64) upto = position + 64;
      for (int w = position; w < upto; w++) begin
        int known;
        known = record[ctx].fill_samples - SAMPLES_PER_WORD * w;
        if (known > SAMPLES_PER_WORD || record[ctx].complete) known = SAMPLES_PER_WORD;
        if (known < SAMPLES_PER_WORD) open_reads++;
        queue_read(2, ctx, w, known);
      end
      wait_reads(ctx, e);
      position = upto;
      if (!p.hold && position - 8 >= record[ctx].released_below + 64) begin
        record[ctx].released_below = ((position - 8) / 64) * 64;
        release_and_wait(1, ctx, record[ctx].released_below, 0, e);
      end
    end
    if (epoch != e) return;
    if (aborted[ctx]) begin
      record[ctx].aborted_seen = 1;
      wait_reads(ctx, e);
      repeat (100 + $urandom % 400) tick();
    end
    while (p.hold && !record[ctx].release_now && epoch == e) tick();
    if (epoch != e) return;
    release_and_wait(1, ctx, 0, 1, e);
    if (record[ctx].aborted_seen) begin
      int waited = 0;
      while (aborted[ctx] && waited < 200 && epoch == e) begin
        tick();
        waited++;
      end
      if (aborted[ctx]) begin
        $display("ERROR: abort flag of ctx %0d still set after release", ctx);
        errors++;
      end
    end
    finish_burst(ctx, e);
  endtask

  // Schedule the plan in window-start order
  task automatic run_plan();
    int order[$];
    int e = epoch;
    for (int i = 0; i < plans.size(); i++) order.push_back(i);
    order.sort() with (plans[item].start_time - (HISTORY_SAMPLES << plans[item].rate_k) - FIRST_TICK);
    foreach (order[i]) begin
      int index = order[i];
      int unsigned window_start = plans[index].start_time - (HISTORY_SAMPLES << plans[index].rate_k);
      while (int'(window_start - now) > LEAD_TICKS && epoch == e) tick();
      if (epoch != e) return;
      open_burst(index);
    end
  endtask

  // Open plans from a given index on, in window-start order
  task automatic run_plan_from(int first);
    int order[$];
    for (int i = first; i < plans.size(); i++) order.push_back(i);
    order.sort() with (plans[item].start_time - (HISTORY_SAMPLES << plans[item].rate_k) - FIRST_TICK);
    foreach (order[i]) begin
      int index;
      int unsigned window_start;
      index = order[i];
      window_start = plans[index].start_time - (HISTORY_SAMPLES << plans[index].rate_k);
      while (int'(window_start - now) > LEAD_TICKS) tick();
      open_burst(index);
    end
  endtask

  // Generate carrier samples by tick
  always @(posedge clk) begin
    if (rst_n && sources_on) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (carrier_rate[c] != 0 && (now & ((1 << carrier_rate[c]) - 1)) == 0) begin
          source_queue.push_back('{carrier: c, stamp: now});
        end
      end
    end
    cycle <= cycle + 1;
    now   <= now + 1;
  end

  // Handshakes at the clock edge
  always @(posedge clk) begin
    sample_taken <= sample_valid && sample_ready;
    for (int p = 0; p < PORTS; p++) read_taken[p] <= read_valid[p] && read_ready[p];
    for (int p = 0; p < 2; p++) release_taken[p] <= release_valid[p] && release_ready[p];
    if (rst_n) begin
      if (sample_valid && sample_ready) begin
        for (int x = 0; x < NUM_CONTEXTS; x++) begin
          if (record[x].live && record[x].carrier == int'(sample.carrier)) begin
            int unsigned delta;
            delta = sample.stamp - record[x].window_start;
            if (int'(delta) >= 0 && (delta >> record[x].rate_k) < record[x].sample_count) begin
              record[x].delivered++;
              record[x].delivered_cycle = cycle;
            end
          end
        end
        void'(source_queue.pop_front());
      end
      for (int p = 0; p < PORTS; p++) begin
        if (read_valid[p] && read_ready[p]) begin
          read_t issued;
          issued = read_pending[p].pop_front();
          issued.issued = cycle;
          read_issued[p].push_back(issued);
        end
        if (data_valid[p]) begin
          read_t want;
          if (read_issued[p].size() == 0) begin
            $display("ERROR: port %0d returned data with no read outstanding", p);
            errors++;
          end else begin
            want = read_issued[p].pop_front();
            if (!word_matches(want, data[p])) begin
              $display("ERROR: port %0d ctx %0d word %0d read %024h, expected %024h", p, want.ctx,
                       want.word, data[p], want.data);
              errors++;
            end
            outstanding[want.ctx]--;
            reads_checked++;
            if (int'(cycle - want.issued) < min_read_latency) begin
              min_read_latency = int'(cycle - want.issued);
            end
          end
        end
      end
      for (int p = 0; p < 2; p++) begin
        if (release_valid[p] && release_ready[p]) begin
          void'(release_pending[p].pop_front());
          release_accepted[p]++;
        end
      end
      if (window_valid && window_ready) begin
        int x;
        int needed;
        x = window;
        needed = HISTORY_SAMPLES + 2 * SEARCH_SYMBOLS + 2 * record[x].uw_length +
            FILTER_TAIL_SAMPLES + 1;
        if (needed > record[x].sample_count) needed = record[x].sample_count;
        if (!record[x].live || record[x].notice || record[x].pool_ended) begin
          $display("ERROR: window notice for ctx %0d not expected", x);
          errors++;
        end else if (record[x].delivered < needed) begin
          $display("ERROR: window notice for ctx %0d after %0d samples, needs %0d", x,
                   record[x].delivered, needed);
          errors++;
        end
        record[x].notice = 1;
      end
      if (fill_valid && fill_ready) begin
        int x;
        x = fill.ctx;
        if (record[x].live && plans[record[x].plan].expect_kind == EXPECT_OVER_CAPACITY) begin
          $display("ERROR: fill notice for ctx %0d not expected", x);
          errors++;
        end else if (!record[x].live || int'(fill.gen) != record[x].gen) begin
          late_fills++;
        end else begin
          int samples;
          bit open;
          samples = int'(fill.samples);
          open = samples % SAMPLES_PER_WORD != 0 && samples != record[x].sample_count;
          if (samples < record[x].fill_samples || samples > record[x].delivered) begin
            $display("ERROR: fill of ctx %0d reports %0d samples after %0d (%0d delivered)", x,
                     samples, record[x].fill_samples, record[x].delivered);
            errors++;
          end
          if (fill.complete != (samples == record[x].sample_count)) begin
            $display("ERROR: fill of ctx %0d complete %0b at %0d of %0d samples", x, fill.complete,
                     samples, record[x].sample_count);
            errors++;
          end
          // Only the end of a slow window writes open words
          if (open && (record[x].rate_k < OPEN_WORD_MIN_K ||
                       samples <= record[x].sample_count - OPEN_WORD_SAMPLES)) begin
            $display("ERROR: fill of ctx %0d at k = %0d reports an open word at %0d of %0d samples",
                     x, record[x].rate_k, samples, record[x].sample_count);
            errors++;
          end
          if (open) open_fills++;
          record[x].fill_samples = samples;
          record[x].complete     = fill.complete;
        end
      end
      if (outcome_valid && outcome_ready) begin
        int x;
        int index;
        expect_e want;
        x = outcome.ctx;
        index = record[x].plan;
        want = plans[index].expect_kind;
        if (!record[x].live || !outcome.has_ctx || outcome.desc_type != DESC_BURST ||
            int'(outcome.carrier) != record[x].carrier || outcome.tag != 16'(index * 7 + 3) ||
            outcome.desc_index != 32'(index + 1000)) begin
          $display("ERROR: outcome fields wrong for ctx %0d", x);
          errors++;
        end
        if (!((want == EXPECT_OVER_CAPACITY && outcome.status == STATUS_OVER_CAPACITY) ||
              (want == EXPECT_OVERRUN && outcome.status == STATUS_OVERRUN))) begin
          $display("ERROR: outcome status %s for plan %0d not expected", outcome.status.name(),
                   index);
          errors++;
        end
        plan_outcome[index]  = int'(outcome.status);
        record[x].pool_ended = 1;
      end
      if (int'(pages_in_use) > peak_pages) peak_pages = int'(pages_in_use);
      if (u_dut.table_write_r) begin
        table_pages[u_dut.table_address_r[TABLE_W-1:4]].push_back(int'(u_dut.table_page_r));
      end
    end
  end

  // Follow the owner of every page, to catch a word written to a page, or a page returned, by a
  // burst that does not hold it

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (page_owner[i]) page_owner[i] = -1;
    end else begin
      if (u_dut.table_write_r) begin
        if (page_owner[u_dut.table_page_r] >= 0) begin
          $display("ERROR: page %0d given to ctx %0d while ctx %0d holds it", u_dut.table_page_r,
                   u_dut.table_address_r[TABLE_W-1:4], page_owner[u_dut.table_page_r]);
          errors++;
        end
        page_owner[u_dut.table_page_r] = int'(u_dut.table_address_r[TABLE_W-1:4]);
      end
      write_page = int'(u_dut.i3_address_r >> ($bits(u_dut.i3_address_r) - PAGE_W));
      if (u_dut.i3_valid_r && page_owner[write_page] != int'(u_dut.i3_ctx_r)) begin
        $display("ERROR: cycle %0d: sample %0d of ctx %0d written to page %0d, held by ctx %0d",
                 cycle, int'(u_dut.i3_samples_r) - 1, u_dut.i3_ctx_r, write_page,
                 page_owner[write_page]);
        errors++;
      end
      if (u_dut.free_push) begin
        if (page_owner[u_dut.free_push_page] != int'(u_dut.release_ctx)) begin
          $display("ERROR: cycle %0d: page %0d returned for ctx %0d, held by ctx %0d", cycle,
                   u_dut.free_push_page, u_dut.release_ctx, page_owner[u_dut.free_push_page]);
          errors++;
        end
        page_owner[u_dut.free_push_page] = -1;
      end
    end
  end

  // Check that every sample at the end of a slow window reaches a fill notice in time
  always @(posedge clk) begin
    if (rst_n && watch_open) begin
      for (int x = 0; x < NUM_CONTEXTS; x++) begin
        if (record[x].live && record[x].rate_k >= OPEN_WORD_MIN_K && !aborted[x] &&
            !record[x].pool_ended && record[x].delivered > record[x].fill_samples &&
            record[x].delivered > record[x].sample_count - OPEN_WORD_SAMPLES &&
            int'(cycle - record[x].delivered_cycle) == OPEN_NOTICE_LIMIT) begin
          $display(
              "ERROR: cycle %0d: ctx %0d sample %0d of %0d not in a fill notice %0d cycles after it was taken (fill %0d)",
              cycle, x, record[x].delivered - 1, record[x].sample_count, OPEN_NOTICE_LIMIT,
              record[x].fill_samples);
          errors++;
        end
      end
    end
  end

  // Count releases that begin while an open write of their burst is still on its way
  always @(posedge clk) begin
    if (rst_n && u_dut.closing_valid) begin
      if ((u_dut.u_gather.o_open_valid &&
           u_dut.u_gather.o_open.ctx == u_dut.closing_ctx) ||
          (u_dut.i2_valid_r && u_dut.i2_open_r && u_dut.i2_word_r.ctx == u_dut.closing_ctx) ||
          (u_dut.u_gather.open_push && u_dut.u_gather.open_word.ctx == u_dut.closing_ctx)) begin
        open_races_met++;
      end
    end
  end

  // Change the rate of one carrier at a given tick
  int rate_change_carrier = -1;
  int unsigned rate_change_tick;
  int rate_change_k;

  always @(posedge clk) begin
    if (rate_change_carrier >= 0 && now == rate_change_tick) begin
      carrier_rate[rate_change_carrier] = rate_change_k;
      $display("cycle %0d: carrier %0d moves to k = %0d", cycle, rate_change_carrier,
               rate_change_k);
    end
  end

  // Count input cycles refused while the stream runs at the full rate
  always @(posedge clk) begin
    if (rst_n && watch_ready) begin
      if (sample_valid && !sample_ready) begin
        if (first_ready_low < 0) begin
          first_ready_low = int'(cycle);
          $display("cycle %0d: first refused sample, word queues hold %0d and %0d, stall %0b",
                   cycle, u_dut.u_gather.queue_count[0], u_dut.u_gather.queue_count[1],
                   u_dut.stall);
        end
        ready_low++;
      end
      if (source_queue.size() > peak_source_queue) peak_source_queue = source_queue.size();
      if (int'(u_dut.u_gather.queue_count[0]) + int'(u_dut.u_gather.queue_count[1]) >
          peak_waiting_words) begin
        peak_waiting_words =
            int'(u_dut.u_gather.queue_count[0]) + int'(u_dut.u_gather.queue_count[1]);
      end
    end
  end

  // Drive the interfaces away from the clock edge
  always @(negedge clk) begin
    if (!sample_valid || sample_taken) begin
      if (rst_n && source_queue.size() > 0 && ($urandom % 100) >= sample_gap_percent) begin
        source_t next;
        next = source_queue[0];
        sample_valid   <= 1'b1;
        sample.carrier <= carrier_t'(next.carrier);
        sample.stamp   <= next.stamp;
        sample.sample  <= sample_value(next.carrier, next.stamp);
      end else begin
        sample_valid <= 1'b0;
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (!read_valid[p] || read_taken[p]) begin
        if (read_pending[p].size() > 0 && ($urandom % 100) >= gap_percent) begin
          read_valid[p] <= 1'b1;
          read_request[p].ctx <= ctx_t'(read_pending[p][0].ctx);
          read_request[p].word <= 16'(read_pending[p][0].word);
        end else begin
          read_valid[p] <= 1'b0;
        end
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (!release_valid[p] || release_taken[p]) begin
        if (release_pending[p].size() > 0) begin
          release_valid[p]   <= 1'b1;
          release_request[p] <= release_pending[p][0];
        end else begin
          release_valid[p] <= 1'b0;
        end
      end
    end
    window_ready <= ($urandom % 100) >= busy_percent;
    fill_ready <= !hold_fill && ($urandom % 100) >= busy_percent;
    outcome_ready <= ($urandom % 100) >= busy_percent;
  end

  // Clear the testbench at a reset
  task automatic reset_testbench();
    epoch++;
    source_queue.delete();
    for (int p = 0; p < PORTS; p++) begin
      read_pending[p].delete();
      read_issued[p].delete();
      read_valid[p] = 1'b0;
    end
    for (int p = 0; p < 2; p++) begin
      release_pending[p].delete();
      release_valid[p] = 1'b0;
    end
    sample_valid = 1'b0;
    free_contexts.delete();
    for (int x = 0; x < NUM_CONTEXTS; x++) begin
      if (record[x].live && plan_ctx[record[x].plan] == x)
        plans[record[x].plan].expect_kind = EXPECT_NONE;
      record[x].live = 0;
      outstanding[x] = 0;
      quarantine_until[x] = 0;
      free_contexts.push_back(x);
    end
  endtask

  // Wait for the pool to drain and check that every page came back
  task automatic check_drained(string label);
    int waited = 0;
    while ((free_contexts.size() != NUM_CONTEXTS || !idle) && waited < 200000) begin
      tick();
      waited++;
    end
    if (!idle || pages_in_use != 0) begin
      $display(
          "open %0d gather %0b i2 %0b i3 %0b release %0b ports %0b%0b%0b endings %0b out %0d fill %0b window %0b",
          u_dut.any_open, u_dut.gather_busy, u_dut.i2_valid_r, u_dut.i3_valid_r,
          u_dut.release_busy, u_dut.port_busy[0], u_dut.port_busy[1], u_dut.port_busy[2],
          u_dut.ending_valid, u_dut.out_state_r, u_dut.fill_valid_r, u_dut.o_window_valid);
      $display("ERROR: %s: pool not drained (idle %0b, %0d pages in use, %0d contexts free)",
               label, idle, pages_in_use, free_contexts.size());
      errors++;
    end
  endtask

  // Test plans
  task automatic plan_overlap();
    int a;
    for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = 0;
    carrier_rate[0] = 2;
    carrier_rate[3] = 5;
    add_plan(0, grid_start(0, 1000), 300, 64);
    a = plans.size() - 1;
    add_plan(0, next_start(a, 1), 200, 128);
    add_plan(0, next_start(a + 1, 20), 160, 32);
    add_plan(3, grid_start(3, 1500), 150, 48);
    add_plan(3, next_start(a + 3, 2), 140, 40);
  endtask

  task automatic plan_wrap();
    int filler;
    for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = 0;
    carrier_rate[0] = 2;
    carrier_rate[1] = 2;
    // Filler takes fresh pages 0 to 126 through its own wrapping table
    add_plan(1, grid_start(1, 1000), 16600, 64);
    filler = plans.size() - 1;
    // The burst under test opens at page 127 and continues on returned pages
    add_plan(0,
             plans[filler].start_time - (HISTORY_SAMPLES << 2) + 126 * 1024 + 512 +
             (HISTORY_SAMPLES << 2),
             2600, 128);
  endtask

  task automatic plan_capacity();
    for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = 3;
    sample_gap_percent = 0;
    // Seven bursts fill their tables and are aborted after their notices
    for (int c = 0; c < 7; c++) add_plan(c, grid_start(c, 1000), 2400, 64, 0, 1, EXPECT_ABORT);
    // One burst completes holding exactly sixteen pages
    add_plan(7, grid_start(7, 1000), 1900, 64, 0, 1);
  endtask

  // Chains of bursts on every carrier up to a horizon in ticks
  task automatic plan_random(int horizon);
    int rates[8] = '{2, 3, 3, 4, 4, 5, 5, 6};
    int heavy_rates[8] = '{2, 3, 3, 3, 4, 4, 5, 5};
    int rotation = $urandom % 8;
    if ($test$plusargs("heavy")) begin
      rates = heavy_rates;
      datapath_lag = 1500;
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      carrier_rate[c] = rates[(c+rotation)%8];
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      int last = -1;
      while (last < 0 || int'(plans[last].start_time - FIRST_TICK) < horizon) begin
        int total;
        int uw;
        total = 128 + $urandom % 500;
        uw = 32 + $urandom % 97;
        if (last < 0)
          add_plan(c, grid_start(c, 800 + $urandom % 3000), total, uw, ($urandom % 7) == 0);
        else add_plan(c, next_start(last, 1 + $urandom % 60), total, uw, ($urandom % 7) == 0);
        last = plans.size() - 1;
      end
    end
  endtask

  task automatic plan_review();
    int first[NUM_CARRIERS];
    for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = 3;
    sample_gap_percent = 0;
    // The datapath starts a burst 3,000 cycles after its estimate, as if queued behind others
    datapath_lag = 3000;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      // Long burst, then 100 data symbols (UW 64, two pilot blocks of 4), then a third
      add_plan(c, grid_start(c, 1000 + 40 * c), 1600, 64);
      first[c] = plans.size() - 1;
      add_plan(c, next_start(first[c], 1), 64 + 100 + 2 * 4, 64);
      add_plan(c, next_start(first[c] + 1, 1), 400, 64);
    end
  endtask

  // Run every carrier at k = 3, so one sample a cycle, with windows of equal word phase. Each
  // chain carrier sends bursts one symbol apart, so two of its windows overlap, and the other
  // burst carriers send one burst each. Starts are spacing ticks apart across carriers.
  task automatic plan_full_rate(int chain_carriers, int burst_carriers, int chain_length,
                                int spacing);
    for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = 3;
    sample_gap_percent = 0;
    for (int c = 0; c < burst_carriers; c++) begin
      add_chain(c, grid_start(c, 1000 + spacing * c), (c < chain_carriers) ? chain_length : 1);
    end
  endtask

  // Slow bursts that end in each word phase, a k = 5 carrier that writes no open words and a
  // k = 2 carrier for background words
  task automatic plan_open_word();
    int last[3];
    for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = 0;
    carrier_rate[0] = 7;
    carrier_rate[1] = 6;
    carrier_rate[2] = 6;
    carrier_rate[3] = 5;
    carrier_rate[4] = 2;
    add_plan(0, grid_start(0, 1000), 130, 32);
    last[0] = plans.size() - 1;
    add_plan(0, next_start(last[0], 3), 131, 40);
    add_plan(1, grid_start(1, 1500), 200, 64);
    last[1] = plans.size() - 1;
    add_plan(1, next_start(last[1], 1), 161, 32);
    add_plan(1, next_start(last[1] + 1, 1), 300, 128);
    add_plan(2, grid_start(2, 2100), 129, 32);
    last[2] = plans.size() - 1;
    add_plan(2, next_start(last[2], 5), 402, 64);
    add_plan(3, grid_start(3, 1200), 500, 64);
    add_plan(3, next_start(plans.size() - 1, 2), 333, 64);
    add_plan(4, grid_start(4, 1000), 12000, 64);
  endtask

  // Three k = 6 windows end together while five faster carriers fill the rest of the input
  // with overlapping bursts, the highest write rate that open words reach
  task automatic plan_open_word_bandwidth();
    int rates[8] = '{6, 6, 6, 2, 2, 2, 3, 4};
    for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = rates[c];
    sample_gap_percent = 0;
    for (int c = 0; c < 3; c++) add_plan(c, grid_start(c, 1000), 300, 64);
    for (int c = 3; c < NUM_CARRIERS; c++) begin
      add_chain(c, grid_start(c, 1000 + 64 * c), (300 << 6) / (256 << rates[c]) + 2);
    end
  endtask

  // A k = 6 burst whose second page is the last fresh page and whose open words cross into a
  // returned page, behind a k = 2 filler that takes the other fresh pages
  task automatic plan_open_word_wrap();
    for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = 0;
    carrier_rate[0] = 6;
    carrier_rate[1] = 2;
    add_plan(1, grid_start(1, 1000), 19000, 64);
    add_plan(0, grid_start(0, 113000), 200, 64);
  endtask

  // Carrier 0 moves from k = 7 to k = 2 at a frame boundary between its bursts, while a k = 6
  // burst of carrier 1 is open across the change
  task automatic plan_open_word_rate_change();
    int first;
    int unsigned change;
    for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = 0;
    carrier_rate[0] = 7;
    carrier_rate[1] = 6;
    add_plan(0, grid_start(0, 1000), 140, 32);
    first = plans.size() - 1;
    add_plan(1, grid_start(1, 20000), 400, 64);
    change = plans[first].start_time + burst_ticks(140, 7) + (TAIL_SAMPLES << 7) + 256;
    change = (change + 127) & ~32'd127;
    rate_change_carrier = 0;
    rate_change_tick = change;
    rate_change_k = 2;
    carrier_rate[0] = 2;
    add_plan(0, change + 2048, 400, 64);
    add_plan(0, next_start(plans.size() - 1, 1), 300, 64);
    carrier_rate[0] = 7;
  endtask

  // Carriers 0 to 6 at k = 3 send chains of bursts one symbol apart whose windows close words
  // in the same tick every 32 cycles, so 14 words queue at each multiple of 64 ticks. Carrier 7
  // at k = 6 is served last in that tick, so its open word waits in the open queue while the
  // no-detect burst is released at different delays.
  task automatic plan_open_word_release_race();
    int last;
    int count;
    int unsigned start;
    for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = 3;
    carrier_rate[7] = 6;
    sample_gap_percent = 0;
    last = -1;
    for (int delay = 0; delay < 13; delay++) begin
      if (last < 0) add_plan(7, grid_start(7, 1000), 128, 32, 1);
      else add_plan(7, next_start(last, 10), 128, 32, 1);
      last = plans.size() - 1;
      plans[last].open_race_delay = delay;
    end
    count = int'(next_start(last, 0) - FIRST_TICK) / 2048 + 2;
    // Window start at 8 modulo 32 ticks closes words at multiples of 32
    start = FIRST_TICK + 512 + 8 + (HISTORY_SAMPLES << 3);
    for (int c = 0; c < 7; c++) add_chain(c, start, count);
  endtask

  // The last word stays open across a release past the stored samples, at k = 7 and k = 6
  task automatic plan_open_word_walk();
    for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = 0;
    carrier_rate[0] = 7;
    carrier_rate[1] = 6;
    carrier_rate[2] = 2;
    add_plan(0, grid_start(0, 1000), 130, 32, 1);
    plans[plans.size()-1].open_walk = 1;
    add_plan(1, grid_start(1, 3000), 200, 32, 1);
    plans[plans.size()-1].open_walk = 1;
    add_plan(2, grid_start(2, 1000), 6000, 64);
  endtask

  task automatic plan_release_race();
    int last;
    for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = 0;
    carrier_rate[0] = 2;
    sample_gap_percent = 0;
    // Each burst ends as no-detect, closed at a different delay after a page's first word
    last = -1;
    for (int delay = 0; delay < 8; delay++) begin
      if (last < 0) add_plan(0, grid_start(0, 1000), 400, 32, 1);
      else add_plan(0, next_start(last, 200), 400, 32, 1);
      last = plans.size() - 1;
      plans[last].race_delay = delay;
    end
  endtask

  task automatic plan_release_past_written();
    int last;
    for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = 0;
    carrier_rate[0] = 1;
    sample_gap_percent = 0;
    // Each no-detect burst releases past its written words twice, the second time at a
    // different delay after the first word of a new page was sent
    last = -1;
    for (int delay = 0; delay < 12; delay++) begin
      if (last < 0) add_plan(0, grid_start(0, 1000), 400, 32, 1);
      else add_plan(0, next_start(last, 200), 400, 32, 1);
      last = plans.size() - 1;
      plans[last].walk_delay = delay;
    end
  endtask

  // Reuse a context as soon as the pool has closed it, as the lowest-free allocator does
  task automatic setup_reuse();
    for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = 0;
    carrier_rate[0] = 2;
    carrier_rate[1] = 2;
    sample_gap_percent = 0;
    quarantine_cycles = 20;
    reuse_first = 1'b1;
  endtask

  // Reuse the context of a burst released before its gather slot was loaded
  task automatic test_reuse_slot();
    int a1, a2, z, w, held_ctx;
    setup_reuse();

    // Two open windows on carrier 0, a third burst queued behind them and released at once
    add_plan(0, grid_start(0, 1000), 600, 64);
    a1 = plans.size() - 1;
    add_plan(0, next_start(a1, 1), 600, 64);
    a2 = plans.size() - 1;
    add_plan(0, next_start(a2, 1), 300, 64);
    z = plans.size() - 1;
    plans[z].early_release = 1;
    add_plan(1, grid_start(1, 2500), 1500, 64);
    w = plans.size() - 1;
    open_burst(a1);
    open_burst(a2);
    open_burst(z);
    held_ctx = plan_ctx[z];
    while (record[held_ctx].live) tick();
    open_burst(w);
    while (!record[plan_ctx[w]].notice) tick();
    $display("reuse: plan %0d took ctx %0d of the released plan %0d", w, plan_ctx[w], z);
    if (plan_ctx[w] != held_ctx) begin
      $display("ERROR: ctx %0d not reused", held_ctx);
      errors++;
    end
    check_drained("reuse_slot");
  endtask

  // Reuse a context while a fill notice of its previous burst waits
  task automatic test_reuse_notice();
    int p, q, held_ctx;
    setup_reuse();
    add_plan(0, grid_start(0, now - FIRST_TICK + 600), 300, 64, 1);
    p = plans.size() - 1;
    add_plan(0, next_start(p, 400), 300, 64);
    q = plans.size() - 1;
    hold_fill = 1'b1;
    open_burst(p);
    held_ctx = plan_ctx[p];
    while (!(fill_valid && fill.ctx == ctx_t'(held_ctx))) tick();
    while (record[held_ctx].live) tick();
    open_burst(q);
    $display("reuse: plan %0d took ctx %0d with the notice of plan %0d waiting (%0d samples)", q,
             plan_ctx[q], p, fill.samples);
    if (plan_ctx[q] != held_ctx) begin
      $display("ERROR: ctx %0d not reused", held_ctx);
      errors++;
    end
    repeat (20) tick();
    hold_fill = 1'b0;
    check_drained("reuse_notice");
  endtask

  // Reuse the contexts of four bursts that overran before their window notices as soon as each
  // outcome has been taken. Their own releases queue behind each other in the release engine.
  task automatic test_reuse_overrun();
    int overrun[4];
    int next[4];
    int extra;

    // Hold every page but four
    plan_capacity();
    run_plan();
    while (pages_in_use != NUM_PAGES) tick();
    while ($countones(aborted) < 7 && cycle < 150000) tick();
    queue_release(1, plan_ctx[7], 4 * PAGE_WORDS, 0);
    while (pages_in_use != NUM_PAGES - 4) tick();

    // Four bursts in step take one page each and run out before their notices
    quarantine_cycles = 0;
    reuse_first = 1'b1;
    for (int i = 0; i < 4; i++) begin
      add_plan(i, grid_start(i, now - FIRST_TICK + 800), 300, 128, 0, 0, EXPECT_OVERRUN);
      overrun[i] = plans.size() - 1;
    end
    for (int i = 0; i < 4; i++) begin
      add_plan(4 + i, grid_start(4 + i, now - FIRST_TICK + 4000 + 400 * i), 300, 64);
      next[i] = plans.size() - 1;
    end
    for (int i = 0; i < 4; i++) open_burst(overrun[i]);

    // Open a new burst on each context as soon as the pool has ended its burst
    for (int i = 0; i < 4; i++) begin
      fork
        automatic int index = i;
        begin
          int ctx;
          ctx = plan_ctx[overrun[index]];
          while (record[ctx].live) tick();
          open_burst(next[index]);
          $display("reuse: plan %0d took ctx %0d after the overrun of ctx %0d", next[index],
                   plan_ctx[next[index]], ctx);
        end
      join_none
    end
    while (plan_ctx[next[0]] < 0 || plan_ctx[next[1]] < 0 || plan_ctx[next[2]] < 0 ||
           plan_ctx[next[3]] < 0) begin
      tick();
    end

    // Free the held pages, so the new bursts fill and complete
    for (int i = 0; i < 8; i++) record[plan_ctx[i]].release_now = 1;
    check_drained("reuse_overrun");
    for (int i = 0; i < 4; i++) begin
      if (!record[plan_ctx[next[i]]].notice) begin
        $display("ERROR: plan %0d never got its window notice", next[i]);
        errors++;
      end
    end
    extra = 0;
    foreach (plan_outcome[i]) if (plan_outcome[i] >= 0) extra++;
    if (extra != 4) begin
      $display("ERROR: %0d pool outcomes, expected 4", extra);
      errors++;
    end
  endtask

  // Clear the enable with bursts at every stage of storing, then run the carrier again
  task automatic test_disable();
    int a, b, c, d, e, f, g;
    int unsigned clear_tick;
    int unsigned clear_cycle;
    int stored_until;
    int ended_until;
    for (int x = 0; x < NUM_CARRIERS; x++) carrier_rate[x] = 0;
    carrier_rate[0] = 2;
    carrier_rate[1] = 3;
    carrier_rate[2] = 5;
    sample_gap_percent = 0;
    clear_tick = FIRST_TICK + 9000;

    // Stored before the clear, stored past its notice, then two queued behind on carrier 0
    add_plan(0, grid_start(0, 1000), 200, 64);
    a = plans.size() - 1;
    add_plan(0, next_start(a, 1), 2000, 64, 0, 0, EXPECT_ABORT);
    b = plans.size() - 1;
    add_plan(0, next_start(b, 1), 300, 64, 0, 0, EXPECT_OVERRUN);
    e = plans.size() - 1;
    add_plan(0, next_start(e, 1), 300, 64, 0, 0, EXPECT_OVERRUN);
    f = plans.size() - 1;

    // Started without its notice on carrier 1, waiting in its slot on carrier 2
    add_plan(1, grid_start(1, 8800), 400, 64, 0, 0, EXPECT_OVERRUN);
    c = plans.size() - 1;
    add_plan(2, grid_start(2, 12000), 200, 64, 0, 0, EXPECT_OVERRUN);
    d = plans.size() - 1;
    foreach (plans[i]) open_burst(i);

    // Clear the enable and drop the samples that are not yet taken, as the ingest does
    while (int'(now - clear_tick) < 0) tick();
    @(negedge clk);
    enable = 1'b0;
    sources_on = 1'b0;
    source_queue.delete();
    clear_cycle = cycle;
    $display("cycle %0d: enable cleared, %0d pages in use", cycle, pages_in_use);
    if (!record[plan_ctx[a]].complete && record[plan_ctx[a]].live) begin
      $display("ERROR: plan %0d not stored before the clear", a);
      errors++;
    end
    if (!record[plan_ctx[b]].notice || record[plan_ctx[c]].notice ||
        record[plan_ctx[c]].delivered == 0 || record[plan_ctx[d]].delivered != 0) begin
      $display("ERROR: the bursts are not at the stages under test when the enable is cleared");
      errors++;
    end

    // Check that every burst stops being stored and every pool outcome leaves within a bound
    stored_until = -1;
    ended_until  = -1;
    for (int waited = 0; waited < 2000 && ended_until < 0; waited++) begin
      bit storing;
      storing = 1'b0;
      for (int x = 0; x < NUM_CONTEXTS; x++) storing = storing || u_dut.writing_r[x];
      if (!storing && stored_until < 0) stored_until = waited;
      if (stored_until >= 0 && plan_outcome[c] >= 0 && plan_outcome[d] >= 0 &&
          plan_outcome[e] >= 0 && plan_outcome[f] >= 0) begin
        ended_until = waited;
      end
      tick();
    end
    $display("enable clear: storing stopped after %0d cycles, pool outcomes after %0d cycles",
             stored_until, ended_until);
    if (stored_until < 0 || stored_until > 100) begin
      $display("ERROR: bursts still stored %0d cycles after the enable was cleared", stored_until);
      errors++;
    end
    if (ended_until < 0) begin
      $display("ERROR: pool outcomes missing after the enable was cleared");
      errors++;
    end
    if (!cleared[plan_ctx[b]] || $countones(cleared) != 1) begin
      $display("ERROR: clear flags %08h, expected only ctx %0d", cleared, plan_ctx[b]);
      errors++;
    end
    check_drained("disable");
    if (!record[plan_ctx[b]].aborted_seen) begin
      $display("ERROR: plan %0d was not aborted toward the datapath", b);
      errors++;
    end
    if (plan_outcome[a] >= 0 || plan_outcome[b] >= 0) begin
      $display("ERROR: plans %0d and %0d must not be ended by the pool", a, b);
      errors++;
    end
    $display("cycle %0d: idle %0d cycles after the clear", cycle, cycle - clear_cycle);

    // Set the enable again and store a later burst of carrier 0 normally
    @(negedge clk);
    enable = 1'b1;
    sources_on = 1'b1;
    add_plan(0, grid_start(0, now - FIRST_TICK + 1000), 300, 64);
    g = plans.size() - 1;
    run_plan_from(g);
    check_drained("disable_again");
    if (!record[plan_ctx[g]].complete || plan_outcome[g] >= 0 || cleared[plan_ctx[g]]) begin
      $display("ERROR: plan %0d not stored normally after the enable was set again", g);
      errors++;
    end
  endtask

  // Reuse the context of a no-detect burst as soon as the report round trip allows, while its
  // release waits behind two long datapath releases in the release engine
  task automatic test_reuse_release();
    int held[2];
    int miss;
    int next;
    int miss_ctx;
    int freed_at;
    setup_reuse();
    carrier_rate[2]   = 2;
    carrier_rate[3]   = 2;
    quarantine_cycles = 32;
    add_plan(1, grid_start(1, 1000), 1700, 64, 0, 1);
    held[0] = plans.size() - 1;
    add_plan(3, grid_start(3, 1100), 1700, 64, 0, 1);
    held[1] = plans.size() - 1;
    add_plan(0, grid_start(0, 1000 + burst_ticks(1700, 2) + 2000), 300, 64, 1);
    miss = plans.size() - 1;
    plans[miss].behind_busy = 1;
    busy_plans.push_back(held[0]);
    busy_plans.push_back(held[1]);
    run_plan();
    miss_ctx = plan_ctx[miss];
    while (record[miss_ctx].live) tick();
    freed_at = int'(cycle);
    repeat (quarantine_cycles) tick();
    if (!pool_open[miss_ctx]) begin
      $display("ERROR: ctx %0d closed within the reuse delay, so its release never waited",
               miss_ctx);
      errors++;
    end
    add_plan(2, grid_start(2, now - FIRST_TICK + 1500), 300, 64);
    next = plans.size() - 1;
    open_burst(next);
    $display("reuse: plan %0d took ctx %0d of the no-detect plan %0d, %0d cycles after its release",
             next, plan_ctx[next], miss, int'(cycle) - freed_at);
    if (plan_ctx[next] != miss_ctx) begin
      $display("ERROR: ctx %0d not reused", miss_ctx);
      errors++;
    end
    check_drained("reuse_release");
  endtask

  // Watchdog
  initial begin
    int limit = 400000;
    void'($value$plusargs("watchdog=%d", limit));
    repeat (limit) @(posedge clk);
    $display("ERROR: watchdog expired");
    $fatal(1);
  end

  initial begin
    for (int p = 0; p < PORTS; p++) begin
      read_valid[p]   = 1'b0;
      read_request[p] = '0;
    end
    for (int p = 0; p < 2; p++) begin
      release_valid[p] = 1'b0;
      release_request[p] = '0;
      release_accepted[p] = 0;
    end
    for (int x = 0; x < NUM_CONTEXTS; x++) begin
      free_contexts.push_back(x);
      record[x] = '{default: 0};
      outstanding[x] = 0;
      quarantine_until[x] = 0;
      allocations[x] = 0;
    end
  end

  // Sequence
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "overlap";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("pbd_pool_tb: test %s, seed %0d", test_name, seed);
    repeat (4) @(posedge clk);
    if (sample_ready !== 1'b0 || read_ready[0] !== 1'b0 || release_ready[0] !== 1'b0) begin
      $display("ERROR: ready high in reset");
      errors++;
    end
    if (fill_valid !== 1'b0 || window_valid !== 1'b0 || outcome_valid !== 1'b0) begin
      $display("ERROR: valid high in reset");
      errors++;
    end
    @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "overlap") begin
      plan_overlap();
      run_plan();
      check_drained("overlap");
    end else if (test_name == "wrap") begin
      plan_wrap();
      run_plan();
      check_drained("wrap");
      begin
        int y;
        bit wrapped;
        y = plan_ctx[1];
        wrapped = 0;
        $display("burst under test ctx %0d took %0d pages, first %0d then %0d", y,
                 table_pages[y].size(), table_pages[y][0], table_pages[y][1]);
        if (table_pages[y][0] == NUM_PAGES - 1 && table_pages[y][1] < NUM_PAGES - 1) wrapped = 1;
        if (!wrapped || table_pages[y].size() <= PAGE_TABLE_ENTRIES) begin
          $display(
              "ERROR: the burst did not cross the pool wrap inside its unique word with a wrapped table");
          errors++;
        end
      end
    end else if (test_name == "capacity") begin
      int late;
      int extra;
      plan_capacity();
      run_plan();
      while (pages_in_use != NUM_PAGES) tick();
      while ($countones(aborted) < 7 && pages_in_use == NUM_PAGES && cycle < 150000) tick();
      repeat (200) tick();
      $display("all %0d pages held, %0d aborted bursts", pages_in_use, $countones(aborted));
      if ($countones(aborted) != 7) begin
        $display("ERROR: %0d bursts aborted, expected 7", $countones(aborted));
        errors++;
      end
      // A new burst finds no page at window open
      add_plan(0, grid_start(0, now - FIRST_TICK + 800), 200, 64, 0, 0, EXPECT_OVER_CAPACITY);
      open_burst(plans.size() - 1);
      while (plan_outcome[plans.size()-1] < 0) tick();
      $display("over capacity reported");
      // Free one page, then a burst runs out before its window notice
      queue_release(1, plan_ctx[7], 64, 0);
      while (pages_in_use != NUM_PAGES - 1) tick();
      add_plan(1, grid_start(1, now - FIRST_TICK + 800), 300, 128, 0, 0, EXPECT_OVERRUN);
      open_burst(plans.size() - 1);
      while (plan_outcome[plans.size()-1] < 0) tick();
      $display("overrun before the window notice reported, %0d pages in use", pages_in_use);
      while (pages_in_use != NUM_PAGES - 1) tick();
      // Window complete in the last word of the only page: the burst is aborted, not ended
      add_plan(2, grid_start(2, now - FIRST_TICK + 800), 300, 50, 0, 0, EXPECT_ABORT);
      open_burst(plans.size() - 1);
      while (!aborted[plan_ctx[plans.size()-1]] && plan_outcome[plans.size()-1] < 0) tick();
      if (plan_outcome[plans.size()-1] >= 0) begin
        $display("ERROR: burst with its notice sent was ended by the pool");
        errors++;
      end else begin
        $display("burst aborted after its window notice");
      end
      // Late release of the aborted bursts
      for (int i = 0; i < 8; i++) begin
        late = plan_ctx[i];
        repeat (50) tick();
        record[late].release_now = 1;
      end
      check_drained("capacity");
      for (int i = 0; i < plans.size(); i++) begin
        if (plans[i].expect_kind == EXPECT_ABORT && !record[plan_ctx[i]].aborted_seen) begin
          $display("ERROR: plan %0d was not seen aborted", i);
          errors++;
        end
      end
      extra = 0;
      foreach (plan_outcome[i]) if (plan_outcome[i] >= 0) extra++;
      if (extra != 2) begin
        $display("ERROR: %0d pool outcomes, expected 2", extra);
        errors++;
      end
    end else if (test_name == "storm") begin
      int first;
      int unsigned offset;
      int stalls;
      // Hold every page, return one burst's sixteen, then open eight bursts in the same tick
      plan_capacity();
      run_plan();
      while ($countones(aborted) < 7 && cycle < 150000) tick();
      while (pages_in_use != NUM_PAGES) tick();
      record[plan_ctx[0]].release_now = 1;
      while (pages_in_use != NUM_PAGES - PAGE_TABLE_ENTRIES) tick();
      first  = plans.size();
      offset = now - FIRST_TICK + 1000;
      for (int c = 0; c < NUM_CARRIERS; c++) add_plan(c, grid_start(c, offset), 128, 32);
      stalls = 0;
      fork
        begin
          for (int i = first; i < first + NUM_CARRIERS; i++) open_burst(i);
        end
        begin
          repeat (4000) begin
            tick();
            if (u_dut.stall) stalls++;
          end
        end
      join
      // The prefetch queue normally refills faster than one page a cycle, so a wait is rare
      $display("%0d cycles waiting for a returning page while eight bursts opened together",
               stalls);
      for (int i = 1; i < 8; i++) record[plan_ctx[i]].release_now = 1;
      check_drained("storm");
      foreach (plan_outcome[i]) begin
        if (plan_outcome[i] >= 0) begin
          $display("ERROR: plan %0d ended by the pool", i);
          errors++;
        end
      end
    end else if (test_name == "table_full") begin
      // A burst that is never released fills its table while pages are free
      for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = 0;
      carrier_rate[0] = 2;
      add_plan(0, grid_start(0, 1000), 2400, 64, 0, 1, EXPECT_ABORT);
      run_plan();
      while (!aborted[plan_ctx[0]] && cycle < 100000) tick();
      repeat (50) tick();
      $display("aborted with %0d pages in use", pages_in_use);
      if (!aborted[plan_ctx[0]] || pages_in_use != PAGE_TABLE_ENTRIES) begin
        $display("ERROR: expected an abort holding %0d pages", PAGE_TABLE_ENTRIES);
        errors++;
      end
      record[plan_ctx[0]].release_now = 1;
      check_drained("table_full");
    end else if (test_name == "bandwidth") begin
      int ctx;
      int started;
      int finished[PORTS];
      for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = 0;
      carrier_rate[0] = 2;
      carrier_rate[1] = 2;
      carrier_rate[2] = 2;
      carrier_rate[3] = 2;
      gap_percent = 0;
      add_plan(0, grid_start(0, 1000), 1000, 64, 0, 1);
      add_plan(1, grid_start(1, 1000), 1400, 64, 0, 1);
      add_plan(2, grid_start(2, 1000), 1400, 64, 0, 1);
      add_plan(3, grid_start(3, 1000), 1400, 64, 0, 1);
      run_plan();
      ctx = plan_ctx[0];
      while (!record[ctx].complete) tick();
      // One port alone, then all three together, while three bursts are still written
      for (int round = 0; round < 2; round++) begin
        started = int'(cycle);
        for (int p = 0; p < PORTS; p++) begin
          finished[p] = 0;
          if (round == 1 || p == 2) begin
            for (int w = 0; w < 512; w++)
            read_pending[p].push_back('{ctx: ctx, word: w, known: SAMPLES_PER_WORD,
                                      data: expected_word(ctx, w), issued: 0});
            outstanding[ctx] += 512;
          end
        end
        while (outstanding[ctx] != 0) begin
          tick();
          for (int p = 0; p < PORTS; p++) begin
            if (finished[p] == 0 && read_pending[p].size() == 0 && read_issued[p].size() == 0 &&
                (round == 1 || p == 2))
              finished[p] = int'(cycle) - started;
          end
        end
        for (int p = 0; p < PORTS; p++) begin
          if (finished[p] == 0) finished[p] = int'(cycle) - started;
        end
        for (int p = 0; p < PORTS; p++) begin
          if (round == 1 || p == 2) begin
            $display("bandwidth %s: port %0d read 512 words in %0d cycles (%0d.%02d words a cycle)",
                     round == 0 ? "alone" : "shared", p, finished[p], 512 / finished[p],
                     (51200 / finished[p]) % 100);
          end
        end
      end
      for (int i = 0; i < 4; i++) record[plan_ctx[i]].release_now = 1;
      check_drained("bandwidth");
    end else if (test_name == "full_rate") begin
      int chain_carriers = 2;
      int burst_carriers = 4;
      int chain_length = 2;
      int spacing = 256;
      void'($value$plusargs("chain_carriers=%d", chain_carriers));
      void'($value$plusargs("spacing=%d", spacing));
      void'($value$plusargs("burst_carriers=%d", burst_carriers));
      void'($value$plusargs("chain_length=%d", chain_length));
      plan_full_rate(chain_carriers, burst_carriers, chain_length, spacing);
      repeat (2) tick();
      watch_ready = 1'b1;
      run_plan();
      check_drained("full_rate");
      watch_ready = 1'b0;
      $display("full_rate: %0d carriers with %0d overlapping bursts, %0d with one", chain_carriers,
               chain_length, burst_carriers - chain_carriers);
      $display(
          "full_rate: sample ready low in %0d cycles (first at cycle %0d), peak input lag %0d samples",
          ready_low, first_ready_low, peak_source_queue);
      $display("full_rate: at most %0d gathered words waiting for the bank write",
               peak_waiting_words);
      if (ready_low != 0) begin
        $display("ERROR: sample ready fell %0d times at the full input rate", ready_low);
        errors++;
      end
      foreach (plan_outcome[i]) begin
        if (plan_outcome[i] >= 0) begin
          $display("ERROR: plan %0d ended by the pool", i);
          errors++;
        end
      end
    end else if (test_name == "open_word") begin
      plan_open_word();
      watch_open = 1'b1;
      run_plan();
      check_drained("open_word");
      $display("open_word: %0d fill notices and %0d reads of open words", open_fills, open_reads);
      if (open_fills == 0 || open_reads == 0) begin
        $display("ERROR: no open word was noticed or read");
        errors++;
      end
    end else if (test_name == "open_word_bandwidth") begin
      plan_open_word_bandwidth();
      repeat (2) tick();
      watch_ready = 1'b1;
      watch_open  = 1'b1;
      run_plan();
      check_drained("open_word_bandwidth");
      watch_ready = 1'b0;
      $display("open_word_bandwidth: sample ready low in %0d cycles, peak input lag %0d samples",
               ready_low, peak_source_queue);
      $display("open_word_bandwidth: at most %0d gathered words waiting, %0d open-word notices",
               peak_waiting_words, open_fills);
      if (ready_low != 0 || peak_waiting_words > 10 || open_fills == 0) begin
        $display("ERROR: ready fell, more than ten words waited or no open word was written");
        errors++;
      end
    end else if (test_name == "open_word_wrap") begin
      int y;
      plan_open_word_wrap();
      watch_open = 1'b1;
      run_plan();
      check_drained("open_word_wrap");
      y = plan_ctx[1];
      $display("open_word_wrap: ctx %0d took %0d pages:", y, table_pages[y].size());
      foreach (table_pages[y][i]) $display("  page %0d", table_pages[y][i]);
      // Burst page 2 starts at sample 512, inside the last 136 samples of 551
      if (table_pages[y].size() != 3 || table_pages[y][1] != NUM_PAGES - 1 ||
          table_pages[y][2] >= NUM_PAGES - 1 || open_fills == 0) begin
        $display("ERROR: the open words did not cross from the last fresh page to a returned one");
        errors++;
      end
    end else if (test_name == "open_word_table_full") begin
      int y;
      int at_abort;
      for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = 0;
      carrier_rate[0] = 6;
      // Burst page 16 starts at sample 4,096, inside the last 136 samples of 4,151
      add_plan(0, grid_start(0, 1000), 2000, 64, 0, 1, EXPECT_ABORT);
      watch_open = 1'b1;
      fork
        run_plan();
      join_none
      while (plan_ctx[0] < 0) tick();
      y = plan_ctx[0];
      while (!aborted[y] && cycle < 400000) tick();
      at_abort = record[y].delivered;
      $display("open_word_table_full: aborted after %0d samples with %0d pages in use", at_abort,
               pages_in_use);
      if (at_abort != 4097 || pages_in_use != PAGE_TABLE_ENTRIES) begin
        $display("ERROR: expected the open write of sample 4096 to abort the burst at 16 pages");
        errors++;
      end
      record[y].release_now = 1;
      check_drained("open_word_table_full");
    end else if (test_name == "open_word_release") begin
      plan_open_word_release_race();
      run_plan();
      check_drained("open_word_release");
      $display("open_word_release: %0d releases began with an open write of their burst on its way",
               open_races_met);
      if (open_races_met == 0) begin
        $display("ERROR: no release met an open write on its way");
        errors++;
      end
    end else if (test_name == "open_word_walk") begin
      plan_open_word_walk();
      watch_open = 1'b1;
      run_plan();
      check_drained("open_word_walk");
    end else if (test_name == "open_word_rate_change") begin
      plan_open_word_rate_change();
      watch_open = 1'b1;
      run_plan();
      check_drained("open_word_rate_change");
      if (open_fills == 0) begin
        $display("ERROR: no open word was noticed");
        errors++;
      end
    end else if (test_name == "random") begin
      plan_random(400000);
      run_plan();
      check_drained("random");
    end else if (test_name == "reset") begin
      plan_random(40000);
      fork
        run_plan();
      join_none
      repeat (30000) tick();
      $display("reset in mid-traffic at cycle %0d, %0d pages in use", cycle, pages_in_use);
      @(negedge clk);
      rst_n = 1'b0;
      reset_testbench();
      repeat (3) @(posedge clk);
      if (sample_ready !== 1'b0 || read_ready[2] !== 1'b0 || release_ready[1] !== 1'b0) begin
        $display("ERROR: ready high in reset");
        errors++;
      end
      if (fill_valid !== 1'b0 || window_valid !== 1'b0 || outcome_valid !== 1'b0) begin
        $display("ERROR: valid high in reset");
        errors++;
      end
      plans.delete();
      plan_ctx.delete();
      plan_outcome.delete();
      // Broadcast a burst and offer a release in the first cycle after reset
      for (int c = 0; c < NUM_CARRIERS; c++) carrier_rate[c] = (c < 4) ? 3 : 0;
      add_plan(0, grid_start(0, now - FIRST_TICK + 600), 300, 64);
      release_pending[0].push_back('{ctx: ctx_t'(31), word_limit: 16'd0, release_all: 1'b1});
      @(negedge clk);
      rst_n = 1'b1;
      release_valid[0]   <= 1'b1;
      release_request[0] <= '{ctx: ctx_t'(31), word_limit: 16'd0, release_all: 1'b1};
      open_burst(0, 1);
      // Chains on carriers 0 to 3 after the first burst
      for (int c = 0; c < 4; c++) begin
        int last;
        last = -1;
        for (int i = 0; i < 5; i++) begin
          int total;
          total = 128 + $urandom % 300;
          if (last < 0 && c == 0) add_plan(c, next_start(0, 1 + $urandom % 40), total, 48);
          else if (last < 0)
            add_plan(c, grid_start(c, now - FIRST_TICK + 900 + 300 * c), total, 48);
          else add_plan(c, next_start(last, 1 + $urandom % 40), total, 48);
          last = plans.size() - 1;
        end
      end
      run_plan_from(1);
      check_drained("reset");
    end else if (test_name == "reuse_slot") begin
      test_reuse_slot();
    end else if (test_name == "reuse_notice") begin
      test_reuse_notice();
    end else if (test_name == "reuse_overrun") begin
      test_reuse_overrun();
    end else if (test_name == "disable") begin
      test_disable();
    end else if (test_name == "reuse_release") begin
      test_reuse_release();
    end else if (test_name == "release_race") begin
      plan_release_race();
      run_plan();
      check_drained("release_race");
    end else if (test_name == "release_past_written") begin
      plan_release_past_written();
      run_plan();
      check_drained("release_past_written");
    end else if (test_name == "review") begin
      plan_review();
      run_plan();
      check_drained("review");
      foreach (plan_outcome[i]) begin
        if (plan_outcome[i] >= 0) begin
          $display("ERROR: plan %0d ended by the pool", i);
          errors++;
        end
      end
      $display("review plan: peak %0d of %0d pages in use", peak_pages, NUM_PAGES);
    end else begin
      $display("ERROR: unknown test %s", test_name);
      $fatal(1);
    end

    foreach (plan_ctx[i]) begin
      if (plan_ctx[i] < 0) begin
        $display("ERROR: plan %0d never opened", i);
        errors++;
      end
      if (plans[i].expect_kind inside {EXPECT_OVER_CAPACITY, EXPECT_OVERRUN} && plan_outcome[i] < 0) begin
        $display("ERROR: plan %0d expected a pool outcome", i);
        errors++;
      end
    end
    $display(
        "summary: %0d bursts, %0d reads checked, read latency %0d cycles, peak %0d pages, %0d cycles, %0d fill notices after release",
        bursts_done, reads_checked, min_read_latency, peak_pages, cycle, late_fills);
    if (reads_checked == 0) begin
      $display("ERROR: no reads checked");
      errors++;
    end
    if (errors != 0) begin
      $display("ERROR: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Report progress
  always @(posedge clk) begin
    if (cycle % 20000 == 0 && cycle != 0) begin
      $display(
          "cycle %0d: %0d bursts done, %0d reads checked, %0d pages in use, %0d samples queued",
          cycle, bursts_done, reads_checked, pages_in_use, source_queue.size());
    end
  end

endmodule
