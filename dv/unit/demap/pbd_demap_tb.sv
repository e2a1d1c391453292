// Demapper and Es/N0 estimator testbench

module pbd_demap_tb;

  import pbd_pkg::*;

  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int POINTS = 16;

  // Result flags of the stimulus
  localparam int PROMPT = 1;
  localparam int HELD = 2;

  // A walk takes one segment of stored symbols a cycle
  localparam int WALK_SYMBOLS_PER_CYCLE = pbd_demap_pkg::FIT_SEGMENT;
  localparam int WAIT_LIMIT = 100_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic burst_valid;
  burst_t burst;
  logic [UW_ENTRIES-1:0][2*UW_MAX_SYMBOLS-1:0] uw_symbols;
  logic [APSK_TABLES-1:0][15:0] apsk_ratio;
  logic [APSK_TABLES-1:0][63:0] apsk_labels;
  logic symbol_valid;
  logic symbol_ready;
  symbol_beat_t symbol;
  logic llr_valid;
  logic llr_ready;
  llr_beat_t llr;
  logic decoded_valid[NUM_ENGINES];
  logic decoded_ready[NUM_ENGINES];
  engine_result_t decoded[NUM_ENGINES];
  logic esn0_valid;
  logic esn0_ready;
  esn0_metrics_t esn0;
  logic idle;
  logic start_valid;
  pbd_demap_pkg::raterec_start_t start;
  logic column_valid[NUM_ENGINES];
  decoded_column_t column[NUM_ENGINES];

  pbd_demap dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_burst_valid  (burst_valid),
      .i_burst        (burst),
      .i_uw_symbols   (uw_symbols),
      .i_apsk_ratio   (apsk_ratio),
      .i_apsk_labels  (apsk_labels),
      .i_symbol_valid (symbol_valid),
      .o_symbol_ready (symbol_ready),
      .i_symbol       (symbol),
      .o_llr_valid    (llr_valid),
      .i_llr_ready    (llr_ready),
      .o_llr          (llr),
      .i_decoded_valid(decoded_valid),
      .o_decoded_ready(decoded_ready),
      .i_decoded      (decoded),
      .i_start_valid  (start_valid),
      .i_start        (start),
      .i_column_valid (column_valid),
      .i_column       (column),
      .o_esn0_valid   (esn0_valid),
      .i_esn0_ready   (esn0_ready),
      .o_esn0         (esn0),
      .o_idle         (idle)
  );

  always #1 clk = ~clk;

  string cases;
  string name;
  int stall_percent = 0;
  int out_stall_percent = 0;
  int reset_at = -1;
  int reset_at_result = -1;
  int reset_delay = 0;
  bit accuracy = 1'b0;
  int accuracy_from = 0;
  int accuracy_to = POINTS - 1;
  int errors = 0;
  int cycle = 0;
  int symbols_sent = 0;
  int held_cycles = 0;
  int llr_checked = 0;
  int esn0_checked = 0;
  int first_cycle = -1;
  int last_cycle = 0;
  bit checking = 1'b0;
  int decode_delay = 40;
  int latency_limit = -1;
  int decoded_at[int];
  int latency_max = 0;
  int latency_count = 0;
  int aided_at[int];
  int aided_latency_max = 0;
  int aided_latency_count = 0;
  bit sanity = 1'b0;
  int sanity_checked = 0;
  real sanity_margin = 1.0e9;
  int data_symbols[NUM_CONTEXTS];
  modulation_e burst_modulation[NUM_CONTEXTS];
  int burst_rate[NUM_CONTEXTS];
  int burst_zc[NUM_CONTEXTS];
  int spread_symbols[int][$];
  real spread_kappa[int][$];
  int waited_cycles = 0;
  int stored_at[int];
  int estimate_max = 0;
  bit expect_wait = 1'b0;
  bit expect_result_wait = 1'b0;
  int result_waits = 0;

  // Walks over decoded symbols
  int walk_ends[int][$];
  bit result_walked[int][$];
  bit result_converged[int][$];
  int offered_at[int];
  int last_walk_end = 0;
  int engine_walk_end[NUM_ENGINES];
  int walks = 0;
  int reports_due = 0;
  int take_limit = 4;
  int take_max = 0;
  int held_min = 1_000_000;
  int min_walked = 0;
  int walked_latency_limit = -1;
  int plain_latency_max = 0;
  int plain_latency_count = 0;
  int walked_latency_min = 1_000_000;
  int walked_latency_max = 0;

  int llr_fd;
  int decoded_count = 0;
  bit burst_drained[NUM_CONTEXTS];
  int esn0_fd;
  int expected_db[int][$];
  int expected_tolerance[int][$];
  real expected_truth[int][$];
  real error_sum[POINTS];
  real error_list[POINTS][$];

  task automatic fail(input string message);
    $display("ERROR: %s (cycle %0d)", message, cycle);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "ERROR: watchdog expired at cycle %0d", cycle);
    if (rst_n && symbol_valid && !symbol_ready) held_cycles <= held_cycles + 1;
  end

  // Ports closed from the cycle after a reset edge
  bit reset_edge = 1'b0;
  always @(posedge clk) reset_edge <= !rst_n;

  always @(negedge clk) begin
    if (reset_edge && (symbol_ready || llr_valid || esn0_valid))
      fail("port active after a reset edge");
  end

  // Random downstream backpressure
  always @(negedge clk) begin
    llr_ready  = ($urandom_range(99) >= out_stall_percent);
    esn0_ready = ($urandom_range(99) >= out_stall_percent);
  end

  // Compare every LLR beat with the model, in order
  always @(posedge clk) begin
    if (rst_n && checking && llr_valid && llr_ready) begin
      string command;
      int fields[7];
      if ($fscanf(llr_fd, " %s", command) != 1 || command != "L") begin
        fail("LLR beat beyond the expected list");
      end else begin
        for (int f = 0; f < 7; f++) void'($fscanf(llr_fd, " %d", fields[f]));
        if (llr.ctx != ctx_t'(fields[0]) || llr.chunk_last != fields[5][0]
            || llr.burst_last != fields[6][0]) begin
          fail($sformatf(
               "beat %0d: ctx %0d flags %0d%0d, expected ctx %0d flags %0d%0d",
               llr_checked,
               llr.ctx,
               llr.chunk_last,
               llr.burst_last,
               fields[0],
               fields[5],
               fields[6]
               ));
        end
        for (int m = 0; m < QM_MAX; m++) begin
          llr_t got;
          logic [QM_MAX*LLR_W-1:0] lanes;
          lanes = llr.llr;
          got   = lanes[LLR_W*m+:LLR_W];
          if (got != llr_t'(fields[1+m])) begin
            fail($sformatf(
                 "beat %0d ctx %0d LLR %0d is %0d, expected %0d",
                 llr_checked,
                 llr.ctx,
                 m,
                 got,
                 fields[1+m]
                 ));
          end
        end
      end
      llr_checked++;
      last_cycle <= cycle;
      if (llr.burst_last) burst_drained[llr.ctx] = 1'b1;
    end
  end

  // Time each combined estimate from its engine result to its first cycle on the port
  always @(posedge clk) begin
    if (rst_n && checking) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (decoded_valid[engine] && decoded_ready[engine] && !decoded[engine].converged)
          decoded_at[int'(decoded[engine].ctx)] = cycle;
        if (decoded_valid[engine] && decoded_ready[engine] && decoded[engine].converged)
          aided_at[int'(decoded[engine].ctx)] = cycle;
      end
      if (esn0_valid && decoded_at.exists(int'(esn0.ctx))) begin
        int latency;
        latency = cycle - decoded_at[int'(esn0.ctx)];
        decoded_at.delete(int'(esn0.ctx));
        if (latency > latency_max) latency_max = latency;
        latency_count++;
      end
      if (esn0_valid && aided_at.exists(int'(esn0.ctx))) begin
        int latency;
        latency = cycle - aided_at[int'(esn0.ctx)];
        aided_at.delete(int'(esn0.ctx));
        if (latency > aided_latency_max) aided_latency_max = latency;
        aided_latency_count++;
      end
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (dut.u_final.held_valid_r[engine] && dut.u_final.blocked_r[engine]) waited_cycles++;
      end
      if (dut.u_final.i_sums_valid) stored_at[int'(dut.u_final.i_sums.ctx)] = cycle;
      if (dut.u_final.combined_done && stored_at.exists(int'(dut.u_final.combined_ctx))) begin
        int formed;
        formed = cycle - stored_at[int'(dut.u_final.combined_ctx)];
        stored_at.delete(int'(dut.u_final.combined_ctx));
        if (formed > estimate_max) estimate_max = formed;
      end
    end
  end

  // Read expected Es/N0 reports up to the next one for a ctx
  // Results of the two engines may be reported in either order, so reports are matched by ctx
  // and kept in order within each ctx.
  function automatic bit expect_report(input int ctx);
    string command;
    int line_ctx;
    int value;
    int tolerance;
    real truth;
    forever begin
      if (expected_db.exists(ctx)) begin
        if (expected_db[ctx].size() != 0) return 1'b1;
      end
      if ($fscanf(esn0_fd, " %s", command) != 1 || command != "N") return 1'b0;
      void'($fscanf(esn0_fd, " %d %d %f %d", line_ctx, value, truth, tolerance));
      expected_db[line_ctx].push_back(value);
      expected_truth[line_ctx].push_back(truth);
      expected_tolerance[line_ctx].push_back(tolerance);
    end
  endfunction

  // Compare every Es/N0 report with the model and record the error against truth
  always @(posedge clk) begin
    if (rst_n && checking && esn0_valid && esn0_ready) begin
      int  ctx;
      int  value;
      int  tolerance;
      real truth;
      ctx = int'(esn0.ctx);
      if (!expect_report(ctx)) begin
        fail($sformatf("Es/N0 report for ctx %0d beyond the expected list", ctx));
      end else begin
        value = expected_db[ctx].pop_front();
        truth = expected_truth[ctx].pop_front();
        tolerance = expected_tolerance[ctx].pop_front();
        if (int'(esn0.esn0_db) > value + tolerance || int'(esn0.esn0_db) < value - tolerance) begin
          fail($sformatf(
               "ctx %0d Es/N0 %0d/256 dB, model %0d/256 dB", ctx, int'(esn0.esn0_db), value));
        end
        check_walk_report(ctx);
        if (sanity) check_spread(ctx, real'(esn0.esn0_db) / 256.0, truth);
        if (truth >= 0 && truth < POINTS && truth == $floor(truth)) begin
          error_list[int'(truth)].push_back(real'(esn0.esn0_db) / 256.0 - truth);
          error_sum[int'(truth)] += real'(esn0.esn0_db) / 256.0 - truth;
        end
        if (esn0_checked < 8) begin
          $display("ctx %0d Es/N0 %.3f dB, truth %.1f dB", ctx, real'(esn0.esn0_db) / 256.0, truth);
        end
      end
      esn0_checked++;
    end
  end

  // Check a report against the spread bound of its burst's data symbols
  task automatic check_spread(input int ctx, input real esn0_db, input real truth);
    int  count;
    real kappa;
    real rho;
    real bound;
    if (spread_symbols[ctx].size() == 0) begin
      fail($sformatf("ctx %0d reported with no burst finished", ctx));
      return;
    end
    count = spread_symbols[ctx].pop_front();
    kappa = spread_kappa[ctx].pop_front();
    rho   = 10.0 ** (truth / 10.0);
    bound = 1.0 + 3.0 * (10.0 / $ln(10.0)) * $sqrt((1.0 + 2.0 / rho + kappa) / count);
    if (bound - (esn0_db > truth ? esn0_db - truth : truth - esn0_db) < sanity_margin)
      sanity_margin = bound - (esn0_db > truth ? esn0_db - truth : truth - esn0_db);
    if (esn0_db > truth + bound || esn0_db < truth - bound) begin
      fail($sformatf(
           "ctx %0d Es/N0 %.2f dB outside %.2f to %.2f dB (%0d data symbols)",
           ctx,
           esn0_db,
           truth - bound,
           truth + bound,
           count
           ));
    end
    sanity_checked++;
  endtask

  // Variance of the point energy of the burst's constellation
  function automatic real energy_variance(input modulation_e modulation, input int ratio);
    real gamma;
    real inner;
    real outer;
    if (modulation != MOD_16APSK) return 0.0;
    gamma = real'(ratio) / 4096.0;
    inner = 16.0 / (4.0 + 12.0 * gamma * gamma);
    outer = gamma * gamma * inner;
    return (4.0 * inner * inner + 12.0 * outer * outer) / 16.0 - 1.0;
  endfunction

  // Time a report against its engine result and the walk it waits for
  task automatic check_walk_report(input int ctx);
    int latency;
    int walk_end;
    bit walked;
    bit converged;
    if (!result_walked.exists(ctx) || result_walked[ctx].size() == 0) begin
      fail($sformatf("ctx %0d reported before its engine result was taken", ctx));
      return;
    end
    reports_due--;
    walked = result_walked[ctx].pop_front();
    converged = result_converged[ctx].pop_front();
    walk_end = walk_ends[ctx].pop_front();
    if (!offered_at.exists(ctx)) return;
    latency = cycle - offered_at[ctx];
    offered_at.delete(ctx);
    if (walked) begin
      // Allow two cycles for the sampling points of the result and the report
      if (cycle + 2 < walk_end)
        fail($sformatf(
             "ctx %0d reported %0d cycles before its walk can have ended", ctx, walk_end - cycle));
      if (latency < walked_latency_min) walked_latency_min = latency;
      if (latency > walked_latency_max) walked_latency_max = latency;
    end else if (converged) begin
      if (latency > plain_latency_max) plain_latency_max = latency;
      plain_latency_count++;
    end
  endtask

  // Note a taken engine result. Walks run one at a time in the order of their results, so the
  // earliest end of each walk follows from the earliest end of the one before.
  task automatic take_result(input int ctx, input int engine, input bit converged, input bit walked,
                             input int flags, input int offered);
    int length;
    int walk_end;
    if ((flags & PROMPT) && cycle - offered > take_limit)
      fail($sformatf(
           "ctx %0d: engine %0d result taken %0d cycles after its offer, limit %0d",
           ctx,
           engine,
           cycle - offered,
           take_limit
           ));
    if (cycle - offered > take_max && (flags & PROMPT)) take_max = cycle - offered;
    if (flags & HELD) begin
      if (cycle < engine_walk_end[engine])
        fail($sformatf(
             "ctx %0d: engine %0d result taken %0d cycles before its previous walk can have ended",
             ctx,
             engine,
             engine_walk_end[engine] - cycle
             ));
      if (cycle - offered < held_min) held_min = cycle - offered;
    end
    walk_end = 0;
    if (walked) begin
      length = data_symbols[ctx] < pbd_demap_pkg::STORE_LIMIT ? data_symbols[ctx] : pbd_demap_pkg::STORE_LIMIT;
      walk_end = (cycle > last_walk_end ? cycle : last_walk_end)
          + (length + WALK_SYMBOLS_PER_CYCLE - 1) / WALK_SYMBOLS_PER_CYCLE;
      last_walk_end = walk_end;
      engine_walk_end[engine] = walk_end;
      walks++;
    end
    reports_due++;
    walk_ends[ctx].push_back(walk_end);
    result_walked[ctx].push_back(walked);
    result_converged[ctx].push_back(converged);
  endtask

  // Send the decoded columns of one engine pass, one a cycle
  task automatic send_columns(input int fd, input int engine, input int pass_number,
                              input int count, input int zc);
    string command;
    int column_index;
    logic [LANES-1:0] bits;
    for (int k = 0; k < count; k++) begin
      if ($fscanf(fd, " %s %d %h", command, column_index, bits) != 3 || command != "C") begin
        fail("decoded column missing");
        break;
      end
      column_valid[engine]  = 1'b1;
      column[engine].pass   = PASS_W'(pass_number);
      column[engine].zc     = ZC_W'(zc);
      column[engine].column = COLUMN_W'(column_index);
      column[engine].bits   = bits;
      @(negedge clk);
    end
    column_valid[engine] = 1'b0;
  endtask

  task automatic apply_reset();
    foreach (burst_drained[c]) burst_drained[c] = 1'b0;
    walk_ends.delete();
    result_walked.delete();
    result_converged.delete();
    offered_at.delete();
    last_walk_end = 0;
    reports_due   = 0;
    foreach (engine_walk_end[e]) engine_walk_end[e] = 0;
    spread_symbols.delete();
    spread_kappa.delete();
    expected_db.delete();
    expected_truth.delete();
    expected_tolerance.delete();
    rst_n = 1'b0;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Note each transfer at the clock edge that makes it
  bit symbol_taken;
  always @(posedge clk) symbol_taken <= symbol_valid && symbol_ready;
  bit decoded_taken[NUM_ENGINES];
  always @(posedge clk) begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      decoded_taken[engine] <= decoded_valid[engine] && decoded_ready[engine];
    end
  end

  task automatic send_symbol(input symbol_beat_t beat);
    if ($urandom_range(99) < stall_percent) begin
      symbol_valid = 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge clk);
    end
    symbol_valid = 1'b1;
    symbol = beat;
    do @(negedge clk); while (!symbol_taken);
    symbol_valid = 1'b0;
    if (first_cycle < 0) first_cycle = cycle;
    symbols_sent++;
  endtask

  task automatic run_case(output bit interrupted);
    int fd;
    string command;
    int fields[6];
    symbol_beat_t beat;
    interrupted = 1'b0;
    fd = $fopen({cases, "/", name, ".txt"}, "r");
    llr_fd = $fopen({cases, "/", name, ".llr"}, "r");
    esn0_fd = $fopen({cases, "/", name, ".esn0"}, "r");
    if (fd == 0 || llr_fd == 0 || esn0_fd == 0) $fatal(1, "ERROR: case %s missing", name);
    checking = 1'b1;
    forever begin
      if ($fscanf(fd, " %s", command) != 1) begin
        fail("case file ended without E");
        break;
      end
      if (command == "E") break;
      if (command == "T") begin
        logic [63:0] labels;
        for (int f = 0; f < 2; f++) void'($fscanf(fd, " %d", fields[f]));
        void'($fscanf(fd, " %h", labels));
        apsk_ratio[fields[0]]  = 16'(fields[1]);
        apsk_labels[fields[0]] = labels;
      end else if (command == "U") begin
        logic [2*UW_MAX_SYMBOLS-1:0] word;
        void'($fscanf(fd, " %d", fields[0]));
        void'($fscanf(fd, " %h", word));
        uw_symbols[fields[0]] = word;
      end else if (command == "B") begin
        for (int f = 0; f < 6; f++) void'($fscanf(fd, " %d", fields[f]));
        burst = '0;
        burst.rate_k = 3'(fields[5]);
        burst.ctx = ctx_t'(fields[0]);
        burst.modulation = modulation_e'(fields[1]);
        burst.rate_index = RATE_INDEX_W'(fields[2]);
        burst.uw_length = 8'(fields[3]);
        burst.uw_index = UW_INDEX_W'(fields[4]);
        burst_modulation[fields[0]] = modulation_e'(fields[1]);
        burst_rate[fields[0]] = fields[2];
        data_symbols[fields[0]] = 0;
        burst_valid = 1'b1;
        @(negedge clk);
        burst_valid = 1'b0;
      end else if (command == "R") begin
        int start_fields[15];
        for (int f = 0; f < 15; f++) void'($fscanf(fd, " %d", start_fields[f]));
        start = '0;
        start.ctx = ctx_t'(start_fields[0]);
        start.rows.buffer = llrbuf_t'(start_fields[1]);
        start.rows.qm = 3'(start_fields[2]);
        start.rows.shape.zc = ZC_W'(start_fields[3]);
        burst_zc[start_fields[0]] = start_fields[3];
        start.rows.shape.has_filler = start_fields[4][0];
        start.rows.shape.filler_column = COLUMN_W'(start_fields[5]);
        start.rows.shape.filler_lane = ZC_W'(start_fields[6]);
        for (int row = 0; row < QM_MAX; row++) begin
          start.rows.row[row].column = COLUMN_W'(start_fields[7+2*row]);
          start.rows.row[row].lane   = ZC_W'(start_fields[8+2*row]);
        end
        start_valid = 1'b1;
        @(negedge clk);
        start_valid = 1'b0;
      end else if (command == "Q") begin
        int wait_cycles = 0;
        // Wait for the report of every result taken so far, so that its contexts can be reused
        while (reports_due != 0) begin
          @(negedge clk);
          if (++wait_cycles > WAIT_LIMIT) begin
            fail($sformatf("%0d reports never came", reports_due));
            break;
          end
        end
      end else if (command == "D") begin
        int wait_cycles;
        int engine;
        int flags;
        int walked;
        int columns;
        int offered;
        engine_result_t result;
        for (int f = 0; f < 5; f++) void'($fscanf(fd, " %d", fields[f]));
        void'($fscanf(fd, " %d %d %d", flags, walked, columns));
        engine = fields[3];
        // Give the result only after the burst's last LLR left, as a decoder would
        wait_cycles = 0;
        while (!burst_drained[fields[0]] && wait_cycles < WAIT_LIMIT) begin
          @(negedge clk);
          wait_cycles++;
        end
        repeat (decode_delay) @(negedge clk);
        send_columns(fd, engine, fields[4], columns, burst_zc[fields[0]]);
        burst_drained[fields[0]] = 1'b0;
        spread_symbols[fields[0]].push_back(data_symbols[fields[0]]);
        spread_kappa[fields[0]].push_back(
            energy_variance(burst_modulation[fields[0]], int'(apsk_ratio[burst_rate[fields[0]]])));
        result = '0;
        result.ctx = ctx_t'(fields[0]);
        result.disagreement = DISAGREEMENT_W'(fields[1]);
        result.converged = fields[2][0];
        result.pass = PASS_W'(fields[4]);
        decoded[engine] = result;
        decoded_valid[engine] = 1'b1;
        offered = cycle;
        offered_at[fields[0]] = cycle;
        // Offer the result until the unit takes it
        do begin
          @(negedge clk);
          if (!decoded_taken[engine]) result_waits++;
        end while (!decoded_taken[engine]);
        decoded_valid[engine] = 1'b0;
        decoded_count++;
        take_result(fields[0], engine, fields[2][0], walked[0], flags, offered);
        if (decoded_count == reset_at_result) begin
          repeat (reset_delay) @(negedge clk);
          if (dut.u_walk.o_idle) fail("the reset after a result met no walk");
          $display("reset during a walk, %0d cycles after result %0d", reset_delay, decoded_count);
          checking = 1'b0;
          apply_reset();
          interrupted = 1'b1;
          reset_at_result = -1;
          break;
        end
      end else if (command == "S") begin
        for (int f = 0; f < 6; f++) void'($fscanf(fd, " %d", fields[f]));
        beat = '0;
        beat.ctx = ctx_t'(fields[0]);
        beat.kind = symbol_kind_e'(fields[1]);
        beat.symbol.i = SYMBOL_W'(fields[2]);
        beat.symbol.q = SYMBOL_W'(fields[3]);
        beat.chunk_last = fields[4][0];
        beat.burst_last = fields[5][0];
        if (beat.kind == SYM_DATA) data_symbols[fields[0]]++;
        send_symbol(beat);
        if (symbols_sent == reset_at) begin
          $display("reset in mid-burst after %0d symbols", symbols_sent);
          checking = 1'b0;
          apply_reset();
          interrupted = 1'b1;
          reset_at = -1;
          break;
        end
        if (symbols_sent % 100000 == 0) $display("%0d symbols sent", symbols_sent);
      end else begin
        fail($sformatf("unknown command %s", command));
        break;
      end
    end
    $fclose(fd);
    if (!interrupted) begin
      int wait_cycles = 0;
      while (!idle || wait_cycles < 20) begin
        @(negedge clk);
        if (++wait_cycles > 20000) begin
          fail("unit never went idle");
          break;
        end
      end
      if ($fscanf(llr_fd, " %s", command) != 1 || command != "E")
        fail("expected LLR beats missing");
      foreach (expected_db[c]) begin
        if (expected_db[c].size() != 0) fail($sformatf("Es/N0 report for ctx %0d missing", c));
      end
      if ($fscanf(esn0_fd, " %s", command) != 1 || command != "E")
        fail("expected Es/N0 reports missing");
    end
    $fclose(llr_fd);
    $fclose(esn0_fd);
  endtask

  // Mean error and 95th percentile of the absolute error at each point
  task automatic report_accuracy();
    $display("Es/N0 error against truth: point, bursts, mean, 95th percentile of |error|");
    for (int point = 0; point < POINTS; point++) begin
      real magnitudes[$];
      real mean;
      real p95;
      int  count;
      bit  judged;
      judged = accuracy && point >= accuracy_from && point <= accuracy_to;
      count  = error_list[point].size();
      if (count == 0) begin
        if (judged) fail($sformatf("no bursts at %0d dB", point));
        continue;
      end
      foreach (error_list[point][k])
      magnitudes.push_back(error_list[point][k] < 0 ? -error_list[point][k] : error_list[point][k]);
      magnitudes.sort();
      mean = error_sum[point] / count;
      p95  = magnitudes[(95*count+99)/100-1];
      $display("  %2d dB  %0d bursts  mean %.3f  p95 %.3f%s", point, count, mean, p95,
               (accuracy && !judged) ? "  (not judged)" : "");
      if (judged) begin
        if (mean > 0.5 || mean < -0.5) fail($sformatf("mean error at %0d dB", point));
        if (p95 > 0.5) fail($sformatf("95th percentile of |error| at %0d dB", point));
      end
    end
  endtask

  initial begin
    bit interrupted;
    burst_valid  = 1'b0;
    symbol_valid = 1'b0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      decoded_valid[engine] = 1'b0;
      decoded[engine] = '0;
      column_valid[engine] = 1'b0;
      column[engine] = '0;
      engine_walk_end[engine] = 0;
    end
    start_valid = 1'b0;
    start = '0;
    burst = '0;
    symbol = '0;
    apsk_ratio = '0;
    uw_symbols = '0;
    apsk_labels = '0;
    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "ERROR: +cases missing");
    if (!$value$plusargs("case=%s", name)) $fatal(1, "ERROR: +case missing");
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("out_stall=%d", out_stall_percent));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("reset_at_result=%d", reset_at_result));
    void'($value$plusargs("reset_delay=%d", reset_delay));
    accuracy = $test$plusargs("accuracy");
    sanity   = $test$plusargs("sanity");
    void'($value$plusargs("accuracy_from=%d", accuracy_from));
    void'($value$plusargs("accuracy_to=%d", accuracy_to));
    void'($value$plusargs("decode_delay=%d", decode_delay));
    void'($value$plusargs("latency_limit=%d", latency_limit));
    void'($value$plusargs("walked_latency_limit=%d", walked_latency_limit));
    void'($value$plusargs("min_walked=%d", min_walked));
    void'($value$plusargs("take_limit=%d", take_limit));
    expect_wait = $test$plusargs("expect_wait");
    expect_result_wait = $test$plusargs("expect_result_wait");
    $display("case %s, input stall %0d%%, output stall %0d%%", name, stall_percent,
             out_stall_percent);

    @(negedge clk);
    apply_reset();
    run_case(interrupted);
    if (interrupted) begin
      $display("replaying the case after reset");
      llr_checked  = 0;
      esn0_checked = 0;
      run_case(interrupted);
    end

    $display("symbols %0d, LLR beats checked %0d, Es/N0 reports checked %0d, cycles held %0d",
             symbols_sent, llr_checked, esn0_checked, held_cycles);
    $display("cycles from first symbol to last LLR %0d", last_cycle - first_cycle);
    report_accuracy();
    $display("combined estimates timed %0d, most cycles from engine result to o_esn0_valid %0d",
             latency_count, latency_max);
    $display("decoder-aided reports timed %0d, most cycles from engine result to o_esn0_valid %0d",
             aided_latency_count, aided_latency_max);
    if (sanity) begin
      $display("reports checked against the spread bound %0d, smallest margin %.2f dB",
               sanity_checked, sanity_margin);
      if (sanity_checked == 0) fail("no report was checked against the spread bound");
    end
    $display("cycles a result waited for its combined estimate %0d", waited_cycles);
    $display("most cycles from stored sums to stored combined estimate %0d", estimate_max);
    $display("cycles an engine result was offered and not taken %0d", result_waits);
    $display(
        "walked bursts %0d, reports from the first offer of their result: fewest cycles %0d, most %0d",
        walks, walks != 0 ? walked_latency_min : 0, walked_latency_max);
    $display("converged reports without a walk %0d, most cycles from the first offer %0d",
             plain_latency_count, plain_latency_max);
    $display("most cycles a result offered at once waited %0d, fewest a held result waited %0d",
             take_max, held_min);
    if (walks < min_walked)
      fail($sformatf("%0d bursts walked, at least %0d expected", walks, min_walked));
    if (walked_latency_limit >= 0) begin
      if (walks == 0) fail("no walked report was timed");
      if (walked_latency_max > walked_latency_limit)
        fail($sformatf(
             "walked report %0d cycles after its first offer, limit %0d",
             walked_latency_max,
             walked_latency_limit
             ));
    end
    if (latency_limit >= 0) begin
      if (latency_count == 0) fail("no combined estimate was timed");
      if (latency_max > latency_limit)
        fail($sformatf(
             "combined estimate %0d cycles after the engine result, limit %0d",
             latency_max,
             latency_limit
             ));
    end
    if (expect_wait && waited_cycles == 0) fail("no result came while its estimate was formed");
    if (expect_result_wait && result_waits == 0) fail("no engine result had to wait to be taken");
    if (llr_checked == 0 || esn0_checked == 0) fail("nothing was checked");
    if (errors != 0) $fatal(1, "ERROR: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
