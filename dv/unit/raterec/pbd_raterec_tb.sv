// Rate recovery testbench

module pbd_raterec_tb;

  import pbd_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic burst_valid;
  burst_t burst;
  logic request_valid;
  logic request_ready;
  ctx_t request;
  logic grant_valid;
  llr_grant_t grant;
  logic abort_valid;
  ctx_t abort_ctx;
  logic chunk_done_valid;
  ctx_t chunk_done;
  logic llr_valid;
  logic llr_ready;
  llr_beat_t llr;
  logic job_valid;
  logic job_ready;
  decode_job_t job;
  logic start_valid;
  pbd_demap_pkg::raterec_start_t start;
  logic read_valid[NUM_ENGINES];
  llrbuf_t read_buffer[NUM_ENGINES];
  logic [COLUMN_W-1:0] read_column[NUM_ENGINES];
  logic [LLR_WORD_W-1:0] read_data[NUM_ENGINES];
  logic release_valid[NUM_ENGINES];
  llrbuf_t release_buffer[NUM_ENGINES];
  logic idle;

  pbd_raterec dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_burst_valid      (burst_valid),
      .i_burst            (burst),
      .i_llr_request_valid(request_valid),
      .o_llr_request_ready(request_ready),
      .i_llr_request      (request),
      .o_llr_grant_valid  (grant_valid),
      .o_llr_grant        (grant),
      .i_llr_abort_valid  (abort_valid),
      .i_llr_abort        (abort_ctx),
      .o_chunk_done_valid (chunk_done_valid),
      .o_chunk_done       (chunk_done),
      .i_llr_valid        (llr_valid),
      .o_llr_ready        (llr_ready),
      .i_llr              (llr),
      .o_job_valid        (job_valid),
      .i_job_ready        (job_ready),
      .o_job              (job),
      .o_start_valid      (start_valid),
      .o_start            (start),
      .i_read_valid       (read_valid),
      .i_read_buffer      (read_buffer),
      .i_read_column      (read_column),
      .o_read_data        (read_data),
      .i_release_valid    (release_valid),
      .i_release_buffer   (release_buffer),
      .o_idle             (idle)
  );

  always #1 clk = ~clk;

  // Test state
  string case_path;
  int stall_percent = 0;
  int job_stall_percent = 0;
  int reset_at = -1;
  int errors = 0;
  int cycle = 0;
  int beats_sent = 0;
  bit in_reset = 1'b1;

  bit granted[NUM_CONTEXTS];
  llrbuf_t granted_buffer[NUM_CONTEXTS];
  bit job_seen[NUM_CONTEXTS];
  bit hold_jobs = 1'b0;
  bit aborted[NUM_CONTEXTS];
  decode_job_t job_of[NUM_CONTEXTS];
  int chunks_sent[NUM_CONTEXTS];
  int chunks_done[NUM_CONTEXTS];
  code_t code_of[NUM_CONTEXTS];
  int reads_checked = 0;
  int lanes_checked = 0;
  int beat_cycles = 0;
  int held_cycles = 0;
  int first_beat_cycle = -1;

  // Expected set-up beats, from the case file
  pbd_demap_pkg::raterec_start_t start_expected[NUM_CONTEXTS];
  bit start_known[NUM_CONTEXTS];
  int start_count[NUM_CONTEXTS];
  llrbuf_t start_buffer[NUM_CONTEXTS];
  pbd_demap_pkg::raterec_start_t short_start;
  bit short_known = 1'b0;
  int starts_checked = 0;

  // Expected read data, indexed by port and column
  logic signed [LLR_W-1:0] expected[NUM_ENGINES][LLR_COLUMNS][LANES];
  bit pipe_valid[2][NUM_ENGINES];
  int pipe_column[2][NUM_ENGINES];

  task automatic fail(input string message);
    $display("ERROR: %s (cycle %0d)", message, cycle);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Watchdog and cycle count
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "ERROR: watchdog expired at cycle %0d", cycle);
  end

  // Ports closed from the cycle after a reset edge
  bit reset_edge = 1'b0;
  always @(posedge clk) reset_edge <= !rst_n;

  // Hold the assertions off until the reset has reached the design
  pbd_tb_assert_hold #(
      .EDGES(1)
  ) u_assert_hold (
      .i_clk(clk)
  );

  always @(negedge clk) begin
    if (reset_edge && (llr_ready || grant_valid || job_valid || chunk_done_valid || start_valid))
    begin
      fail("port active after a reset edge");
    end
  end

  // Monitor set-up beats, grants, jobs and chunk completions
  always @(posedge clk) begin
    if (rst_n) begin
      if (start_valid) begin
        pbd_demap_pkg::raterec_start_t want;
        want = start_expected[start.ctx];
        want.rows.buffer = start.rows.buffer;
        if (!start_known[start.ctx]) begin
          fail($sformatf("set-up beat for ctx %0d, which has no expected row starts", start.ctx));
        end else if (start != want) begin
          fail($sformatf("set-up beat of ctx %0d: %h, expected %h (buffer aside)", start.ctx,
                         start, want));
        end
        start_count[start.ctx] <= start_count[start.ctx] + 1;
        start_buffer[start.ctx] <= start.rows.buffer;
        starts_checked <= starts_checked + 1;
      end
      if (grant_valid) begin
        if (start_count[grant.ctx] != 1 || start_buffer[grant.ctx] != grant.buffer) begin
          fail($sformatf("grant of ctx %0d buffer %0d after %0d set-up beats (buffer %0d)",
                         grant.ctx, grant.buffer, start_count[grant.ctx],
                         start_buffer[grant.ctx]));
        end
        if (granted[grant.ctx]) fail($sformatf("second grant for ctx %0d", grant.ctx));
        granted[grant.ctx] <= 1'b1;
        granted_buffer[grant.ctx] <= grant.buffer;
      end
      if (job_valid && job_ready) begin
        if (job_seen[job.ctx]) fail($sformatf("second job for ctx %0d", job.ctx));
        job_seen[job.ctx] <= 1'b1;
        job_of[job.ctx]   <= job;
      end
      if (chunk_done_valid) chunks_done[chunk_done] <= chunks_done[chunk_done] + 1;
      if (llr_valid && llr_ready) beat_cycles <= beat_cycles + 1;
      if (llr_valid && !llr_ready) held_cycles <= held_cycles + 1;
    end
  end

  // Random decoder scheduler backpressure
  always @(negedge clk) begin
    job_ready = !hold_jobs && ($urandom_range(99) >= job_stall_percent);
  end

  // Check engine reads two cycles after each request
  always @(posedge clk) begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (pipe_valid[1][e]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          logic signed [LLR_W-1:0] got;
          got = read_data[e][LLR_W*lane+:LLR_W];
          lanes_checked++;
          if (got !== expected[e][pipe_column[1][e]][lane]) begin
            fail($sformatf(
                 "port %0d column %0d lane %0d read %0d expected %0d",
                 e,
                 pipe_column[1][e],
                 lane,
                 got,
                 expected[e][pipe_column[1][e]][lane]
                 ));
          end
        end
        reads_checked++;
      end
      pipe_valid[1][e]  <= pipe_valid[0][e];
      pipe_column[1][e] <= pipe_column[0][e];
      pipe_valid[0][e]  <= read_valid[e];
      pipe_column[0][e] <= int'(read_column[e]);
    end
  end

  task automatic clear_state();
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      granted[c] = 1'b0;
      job_seen[c] = 1'b0;
      aborted[c] = 1'b0;
      chunks_sent[c] = 0;
      chunks_done[c] = 0;
      start_known[c] = 1'b0;
      start_count[c] = 0;
    end
  endtask

  // Read the expected set-up beat of a burst: filler flag, column and lane, then a column
  // and lane for each of the four rows
  task automatic read_start(input int fd, output pbd_demap_pkg::raterec_start_t value);
    int fields[3+2*QM_MAX];
    for (int f = 0; f < 3 + 2 * QM_MAX; f++) begin
      if ($fscanf(fd, " %d", fields[f]) != 1) fail("short row start line");
    end
    value = '0;
    value.rows.shape.has_filler = fields[0][0];
    value.rows.shape.filler_column = COLUMN_W'(fields[1]);
    value.rows.shape.filler_lane = ZC_W'(fields[2]);
    for (int row = 0; row < QM_MAX; row++) begin
      value.rows.row[row].column = COLUMN_W'(fields[3+2*row]);
      value.rows.row[row].lane = ZC_W'(fields[4+2*row]);
    end
  endtask

  // Expect the set-up beat of a burst just announced
  task automatic expect_start(input int ctx, input pbd_demap_pkg::raterec_start_t value);
    start_expected[ctx] = value;
    start_expected[ctx].ctx = ctx_t'(ctx);
    start_expected[ctx].rows.qm = code_of[ctx].qm;
    start_expected[ctx].rows.shape.zc = code_of[ctx].zc;
    start_known[ctx] = 1'b1;
    start_count[ctx] = 0;
  endtask

  // Expect the row starts of the short bursts that the testbench makes itself
  task automatic expect_short(input int ctx);
    if (!short_known) fail("the case file gives no row starts for short bursts");
    expect_start(ctx, short_start);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    in_reset = 1'b1;
    repeat (6) @(negedge clk);
    clear_state();
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic send_burst(input int ctx, input int qm, input int zc, input int kprime,
                            input int filler, input int ncb, input int data_symbols,
                            input int end_time, input int carrier, input int e_bits);
    burst = '0;
    burst.ctx = ctx_t'(ctx);
    burst.carrier = carrier_t'(carrier);
    burst.end_time = stime_t'(end_time);
    burst.data_symbols = 14'(data_symbols);
    burst.code.kprime = KPRIME_W'(kprime);
    burst.code.payload_bits = KPRIME_W'(kprime - 24);
    burst.code.zc = ZC_W'(zc);
    burst.code.filler = KPRIME_W'(filler);
    burst.code.ncb = NCB_W'(ncb);
    burst.code.e_bits = E_W'(e_bits);
    burst.code.qm = 3'(qm);
    code_of[ctx] = burst.code;
    burst_valid = 1'b1;
    @(negedge clk);
    burst_valid = 1'b0;
  endtask

  task automatic send_request(input int ctx);
    int wait_cycles = 0;
    request_valid = 1'b1;
    request = ctx_t'(ctx);
    while (!request_ready) @(negedge clk);
    @(negedge clk);
    request_valid = 1'b0;
    while (!granted[ctx]) begin
      @(negedge clk);
      if (++wait_cycles > 2000) begin
        fail($sformatf("no grant for ctx %0d", ctx));
        return;
      end
    end
    $display("granted ctx %0d buffer %0d", ctx, granted_buffer[ctx]);
  endtask

  task automatic send_beat(input llr_beat_t beat);
    if ($urandom_range(99) < stall_percent) begin
      llr_valid = 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge clk);
    end
    llr_valid = 1'b1;
    llr = beat;
    while (!llr_ready) @(negedge clk);
    @(negedge clk);
    llr_valid = 1'b0;
    if (first_beat_cycle < 0) first_beat_cycle = cycle;
    beats_sent++;
    if (beat.chunk_last) chunks_sent[beat.ctx]++;
  endtask

  task automatic send_abort(input int ctx);
    abort_valid = 1'b1;
    abort_ctx   = ctx_t'(ctx);
    @(negedge clk);
    abort_valid  = 1'b0;
    aborted[ctx] = 1'b1;
    $display("aborted ctx %0d", ctx);
  endtask

  // Read every column of a finished burst and release its buffer
  task automatic check_burst(input int fd, input int ctx);
    int port = ctx % NUM_ENGINES;
    int wait_cycles = 0;
    int column;
    int value;
    for (int c = 0; c < LLR_COLUMNS; c++) begin
      void'($fscanf(fd, " C %d", column));
      for (int lane = 0; lane < LANES; lane++) begin
        void'($fscanf(fd, " %d", value));
        expected[port][column][lane] = LLR_W'(value);
      end
    end
    while (!job_seen[ctx]) begin
      @(negedge clk);
      if (++wait_cycles > 20000) begin
        fail($sformatf("no job for ctx %0d", ctx));
        return;
      end
    end
    if (job_of[ctx].buffer != granted_buffer[ctx]) fail("job names another buffer");
    if (job_of[ctx].end_time != stime_t'(1000 + ctx)) fail("job end time");
    if (job_of[ctx].carrier != carrier_t'(ctx % 8)) fail("job carrier");
    if (job_of[ctx].code != code_of[ctx]) fail("job code parameters");
    if (chunks_done[ctx] != chunks_sent[ctx]) begin
      fail($sformatf("ctx %0d chunk done %0d of %0d", ctx, chunks_done[ctx], chunks_sent[ctx]));
    end
    for (int c = 0; c < LLR_COLUMNS; c++) begin
      read_valid[port]  = 1'b1;
      read_buffer[port] = granted_buffer[ctx];
      read_column[port] = COLUMN_W'(c);
      @(negedge clk);
    end
    read_valid[port] = 1'b0;
    repeat (3) @(negedge clk);
    release_valid[port]  = 1'b1;
    release_buffer[port] = granted_buffer[ctx];
    @(negedge clk);
    release_valid[port] = 1'b0;
    $display("checked ctx %0d buffer %0d: 50 columns", ctx, granted_buffer[ctx]);
  endtask

  // Abort a burst at every delay around its grant; no buffer may stay owned
  task automatic abort_sweep();
    int grants = 0;
    for (int delay = 60; delay < 200; delay++) begin
      granted[30] = 1'b0;
      send_burst(30, 2, 96, 900, 60, 4800, 500, 1030, 6, 1000);
      expect_short(30);
      request_valid = 1'b1;
      request = ctx_t'(30);
      while (!request_ready) @(negedge clk);
      @(negedge clk);
      request_valid = 1'b0;
      repeat (delay) @(negedge clk);
      send_abort(30);
      repeat (200) @(negedge clk);
      if (granted[30]) grants++;
      if (start_count[30] != 1) begin
        fail($sformatf("%0d set-up beats for a set-up aborted %0d cycles after the request",
                       start_count[30], delay));
      end
    end
    $display("abort sweep: 140 aborts, %0d after the grant", grants);
    if (grants == 0 || grants == 140) fail("abort sweep missed the grant cycle");

    // Abort at every delay after a chunk's last beat, across its flush and marker
    for (int delay = 0; delay < 24; delay++) begin
      llr_beat_t beat;
      granted[29] = 1'b0;
      send_burst(29, 2, 96, 900, 60, 4800, 500, 1029, 5, 1000);
      expect_short(29);
      send_request(29);
      beat = '0;
      beat.ctx = ctx_t'(29);
      for (int j = 0; j < 100; j++) begin
        beat.llr[0] = llr_t'(j % 31);
        beat.chunk_last = (j == 99);
        send_beat(beat);
      end
      repeat (delay) @(negedge clk);
      send_abort(29);
      repeat (60) @(negedge clk);
    end
    $display("abort sweep: 24 aborts after a chunk end");
  endtask

  // Send a whole burst of 100 beats and request its buffer first
  task automatic send_short_burst(input int ctx);
    llr_beat_t beat;
    granted[ctx]  = 1'b0;
    job_seen[ctx] = 1'b0;
    send_burst(ctx, 2, 96, 900, 60, 4800, 500, 1000 + ctx, ctx % 8, 1000);
    expect_short(ctx);
    send_request(ctx);
    beat = '0;
    beat.ctx = ctx_t'(ctx);
    for (int j = 0; j < 100; j++) begin
      beat.llr[0] = llr_t'(j % 31);
      beat.chunk_last = (j == 99);
      beat.burst_last = (j == 99);
      send_beat(beat);
    end
  endtask

  // Abort a burst at every delay after its last beat while its job waits behind another one
  // that the decoder scheduler has not taken: the aborted job is never offered and its buffer
  // comes back
  task automatic abort_after_last();
    int dropped = 0;
    for (int delay = 0; delay < 40; delay++) begin
      hold_jobs = 1'b1;
      send_short_burst(27);
      repeat (20) @(negedge clk);
      send_short_burst(28);
      repeat (delay) @(negedge clk);
      send_abort(28);
      repeat (5) @(negedge clk);
      hold_jobs = 1'b0;
      repeat (60) @(negedge clk);
      if (!job_seen[27]) fail("job of ctx 27 not taken");
      if (job_seen[28]) begin
        fail($sformatf("job offered for ctx 28 aborted %0d cycles after its last beat", delay));
      end else begin
        dropped++;
      end
      release_valid[0]  = 1'b1;
      release_buffer[0] = granted_buffer[27];
      @(negedge clk);
      release_valid[0] = 1'b0;
      repeat (5) @(negedge clk);
    end
    $display("abort after last: %0d of 40 aborted jobs kept from the decoder", dropped);
    if (dropped != 40) fail("an aborted job was offered");
  endtask

  // Every buffer must be free again at the end
  task automatic check_all_free();
    for (int c = 16; c < 16 + NUM_LLR_BUFFERS; c++) begin
      granted[c] = 1'b0;
      send_burst(c, 2, 96, 900, 60, 4800, 500, 1000 + c, c % 8, 1000);
      expect_short(c);
      send_request(c);
    end
    if (request_ready) fail("a seventeenth buffer was offered");
    $display("all %0d buffers granted again", NUM_LLR_BUFFERS);
  endtask

  task automatic run_case(output bit interrupted);
    int fd;
    string command;
    int ctx;
    int fields[10];
    llr_beat_t beat;
    pbd_demap_pkg::raterec_start_t expected_start;
    interrupted = 1'b0;
    fd = $fopen(case_path, "r");
    if (fd == 0) $fatal(1, "ERROR: cannot open %s", case_path);
    forever begin
      if ($fscanf(fd, " %s", command) != 1) begin
        fail("case file ended without E");
        break;
      end
      if (command == "E") break;
      case (command)
        "B": begin
          for (int f = 0; f < 10; f++) void'($fscanf(fd, " %d", fields[f]));
          send_burst(fields[0], fields[1], fields[2], fields[3], fields[4], fields[5], fields[6],
                     fields[7], fields[8], fields[9]);
        end
        "Q": begin
          read_start(fd, short_start);
          short_known = 1'b1;
        end
        "S": begin
          void'($fscanf(fd, " %d", ctx));
          read_start(fd, expected_start);
          expect_start(ctx, expected_start);
        end
        "R": begin
          void'($fscanf(fd, " %d", ctx));
          send_request(ctx);
        end
        "A": begin
          void'($fscanf(fd, " %d", ctx));
          send_abort(ctx);
        end
        "L": begin
          for (int f = 0; f < 7; f++) void'($fscanf(fd, " %d", fields[f]));
          beat = '0;
          beat.ctx = ctx_t'(fields[0]);
          for (int m = 0; m < QM_MAX; m++) beat.llr[m] = LLR_W'(fields[1+m]);
          beat.chunk_last = fields[5][0];
          beat.burst_last = fields[6][0];
          send_beat(beat);
          if (beats_sent == reset_at) begin
            $display("reset in mid-burst after %0d beats", beats_sent);
            apply_reset();
            interrupted = 1'b1;
            reset_at = -1;
            break;
          end
        end
        "W": begin
          void'($fscanf(fd, " %d", ctx));
          check_burst(fd, ctx);
        end
        default: begin
          fail($sformatf("unknown command %s", command));
          break;
        end
      endcase
    end
    $fclose(fd);
  endtask

  initial begin
    string cases;
    string name;
    bit interrupted;
    burst_valid = 1'b0;
    request_valid = 1'b0;
    abort_valid = 1'b0;
    llr_valid = 1'b0;
    burst = '0;
    llr = '0;
    request = '0;
    abort_ctx = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      read_valid[e] = 1'b0;
      read_buffer[e] = '0;
      read_column[e] = '0;
      release_valid[e] = 1'b0;
      release_buffer[e] = '0;
    end
    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "ERROR: +cases missing");
    if (!$value$plusargs("case=%s", name)) $fatal(1, "ERROR: +case missing");
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("job_stall=%d", job_stall_percent));
    void'($value$plusargs("reset_at=%d", reset_at));
    case_path = {cases, "/", name, ".txt"};
    $display("case %s, input stall %0d%%, job stall %0d%%", name, stall_percent, job_stall_percent);

    @(negedge clk);
    apply_reset();
    run_case(interrupted);
    if (interrupted) begin
      $display("replaying the case after reset");
      run_case(interrupted);
    end
    repeat (20) @(negedge clk);
    if (!idle) fail("unit not idle at the end");
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      if (aborted[c] && job_seen[c]) fail($sformatf("aborted ctx %0d reached the decoder", c));
    end
    if ($test$plusargs("abort_sweep")) abort_sweep();
    if ($test$plusargs("abort_after_last")) abort_after_last();
    check_all_free();

    $display("beats %0d, cycles held by the unit %0d, column reads %0d, lanes %0d", beats_sent,
             held_cycles, reads_checked, lanes_checked);
    $display("set-up beats checked against the row starts %0d", starts_checked);
    if (reads_checked == 0) fail("no column was checked");
    if (starts_checked == 0) fail("no set-up beat was checked");
    if (errors != 0) $fatal(1, "ERROR: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
