// LDPC engine testbench

module pbd_ldpc_tb #(
    parameter int SLOTS = pbd_ldpc_pkg::STATE_SLOTS
);
  import pbd_pkg::*;

  localparam int MAX_JOBS = 32;
  localparam int RESET_CYCLES = 5;
  localparam int DECODE_BUDGET = 2400;
  localparam int RELEASE_DELAY_MAX = 4;

  // Job parameters and expected results from the case files
  typedef struct {
    int zc;
    int ils;
    int rows;
    int kprime;
    int limit;
    int early_stop;
    int iterations;
    int converged;
    int float_ok;
    int model_ok;
  } case_job_t;

  logic clk;
  logic rst_n;

  logic job_valid;
  logic job_ready;
  engine_job_t job;
  logic read_valid;
  llrbuf_t read_buffer;
  logic [COLUMN_W-1:0] read_column;
  logic [LLR_WORD_W-1:0] read_data;
  logic release_valid;
  llrbuf_t release_buffer;
  logic hard_valid;
  logic hard_ready;
  hard_beat_t hard;
  logic result_valid;
  logic result_ready;
  engine_result_t result;
  logic column_valid;
  decoded_column_t column;
  logic idle;

  pbd_ldpc #(
      .SLOTS(SLOTS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_job_valid     (job_valid),
      .o_job_ready     (job_ready),
      .i_job           (job),
      .o_read_valid    (read_valid),
      .o_read_buffer   (read_buffer),
      .o_read_column   (read_column),
      .i_read_data     (read_data),
      .o_release_valid (release_valid),
      .o_release_buffer(release_buffer),
      .o_hard_valid    (hard_valid),
      .i_hard_ready    (hard_ready),
      .o_hard          (hard),
      .o_result_valid  (result_valid),
      .i_result_ready  (result_ready),
      .o_result        (result),
      .o_column_valid  (column_valid),
      .o_column        (column),
      .o_idle          (idle)
  );

  // Settings
  string case_root;
  string case_name;
  string data_folder;
  int hard_stall;
  int result_stall;
  int job_gap;
  int reset_job;
  int reset_delay;
  bit reset_on_hard;
  int watchdog_cycles;

  // Case data
  case_job_t jobs[MAX_JOBS];
  int job_count;
  logic [LLR_WORD_W-1:0] llr_memory[MAX_JOBS*LLR_COLUMNS];
  logic [LANES-1:0] model_memory[MAX_JOBS*BG2_INFO_COLUMNS];
  logic [LANES-1:0] truth_memory[MAX_JOBS*BG2_INFO_COLUMNS];
  logic [LANES-1:0] decoded_memory[MAX_JOBS*LLR_COLUMNS];

  // LLR buffer model
  logic [LLR_WORD_W-1:0] buffer_memory[NUM_LLR_BUFFERS][LLR_COLUMNS];
  logic [NUM_LLR_BUFFERS-1:0] buffer_owned;
  logic [LLR_WORD_W-1:0] read_data_1;

  // Scoreboard state
  int cycle;
  int errors;
  int next_job;
  int gap_count;
  int active_job;
  int accept_cycle;
  int last_read_cycle;
  int release_count;
  int expected_column;
  int truth_errors;
  logic job_held;
  bit reset_edge_r = 1'b0;
  logic [LANES-1:0] received_bits[BG2_INFO_COLUMNS];
  int decode_cycles[MAX_JOBS];
  int decoded_jobs;
  int converged_jobs;
  int expected_decoded;
  int expected_pass;
  int result_cycle;
  int pass_gap;
  int column_beats;

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Read the case files
  initial begin
    int file;
    int fields;
    if (!$value$plusargs("cases=%s", case_root)) begin
      $display("ERROR: +cases missing");
      $fatal(1);
    end
    if (!$value$plusargs("case=%s", case_name)) begin
      $display("ERROR: +case missing");
      $fatal(1);
    end
    data_folder = {case_root, "/", case_name};
    if (!$value$plusargs("hard_stall=%d", hard_stall)) hard_stall = 0;
    if (!$value$plusargs("result_stall=%d", result_stall)) result_stall = 0;
    if (!$value$plusargs("job_gap=%d", job_gap)) job_gap = 3;
    if (!$value$plusargs("reset_job=%d", reset_job)) reset_job = -1;
    if (!$value$plusargs("reset_delay=%d", reset_delay)) reset_delay = 500;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 200000;
    reset_on_hard = $test$plusargs("reset_on_hard");

    file = $fopen({data_folder, "/jobs.txt"}, "r");
    if (file == 0) begin
      $display("ERROR: cannot open %s/jobs.txt", data_folder);
      $fatal(1);
    end
    fields = $fscanf(file, "%d", job_count);
    if (fields != 1 || job_count < 1 || job_count > MAX_JOBS) begin
      $display("ERROR: bad job count in %s/jobs.txt", data_folder);
      $fatal(1);
    end
    for (int index = 0; index < job_count; index++) begin
      fields = $fscanf(
          file,
          "%d %d %d %d %d %d %d %d %d %d",
          jobs[index].zc,
          jobs[index].ils,
          jobs[index].rows,
          jobs[index].kprime,
          jobs[index].limit,
          jobs[index].early_stop,
          jobs[index].iterations,
          jobs[index].converged,
          jobs[index].float_ok,
          jobs[index].model_ok
      );
      if (fields != 10) begin
        $display("ERROR: job line %0d of %s/jobs.txt has %0d fields", index, data_folder, fields);
        $fatal(1);
      end
    end
    $fclose(file);
    $readmemh({data_folder, "/llr.hex"}, llr_memory, 0, job_count * LLR_COLUMNS - 1);
    $readmemh({data_folder, "/model.hex"}, model_memory, 0, job_count * BG2_INFO_COLUMNS - 1);
    $readmemh({data_folder, "/truth.hex"}, truth_memory, 0, job_count * BG2_INFO_COLUMNS - 1);
    $readmemh({data_folder, "/decoded.hex"}, decoded_memory, 0, job_count * LLR_COLUMNS - 1);
    $display("tb: %0d jobs from %s, %0d state slots, hard stall %0d%%, result stall %0d%%",
             job_count, data_folder, SLOTS, hard_stall, result_stall);
  end

  // Hold the assertions off until the reset has reached the design
  pbd_tb_assert_hold #(
      .EDGES(1)
  ) u_assert_hold (
      .i_clk(clk)
  );

  // Reset at the start and once in the middle of a chosen job
  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    if (reset_job >= 0) begin
      if (reset_on_hard) begin
        wait (job_held && active_job == reset_job && hard_valid && hard_ready);
      end else begin
        wait (job_held && active_job == reset_job);
      end
      repeat (reset_delay) @(posedge clk);
      $display("tb: reset during job %0d at cycle %0d", reset_job, cycle);
      rst_n <= 1'b0;
      repeat (RESET_CYCLES) @(posedge clk);
      rst_n <= 1'b1;
    end
  end

  // Answer engine reads exactly two cycles later
  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_data_1 <= buffer_memory[read_buffer][read_column];
    end else begin
      read_data_1 <= 'x;
    end
    read_data <= read_data_1;
  end

  // Drive jobs, check outputs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $display("ERROR: watchdog expired at cycle %0d with %0d of %0d jobs done", cycle,
               decoded_jobs, job_count);
      $fatal(1);
    end

    // Check the outputs in every cycle that follows a reset edge
    if (reset_edge_r && (job_ready || hard_valid || result_valid || read_valid || release_valid
        || column_valid)) begin
      $display("ERROR: engine output active after a reset edge at cycle %0d", cycle);
      errors <= errors + 1;
    end
    reset_edge_r <= !rst_n;

    if (!rst_n) begin
      // A reset drops the held job. It is offered again from inside the reset so that
      // the first cycle after reset already carries a valid job.
      job_held <= 1'b0;
      buffer_owned <= '0;
      gap_count <= 0;
      expected_decoded <= 0;
      expected_pass <= 0;
      result_cycle <= -1;
      if (job_held) begin
        next_job <= active_job;
        present_job(active_job);
      end else if (cycle > RESET_CYCLES && !job_valid && next_job < job_count) begin
        present_job(next_job);
      end
    end else begin
      // Present the next job, or keep the one waiting for ready
      if (job_valid && job_ready) begin
        job_valid <= 1'b0;
        job_held <= 1'b1;
        active_job <= next_job;
        accept_cycle <= cycle;
        release_count <= 0;
        expected_column <= 0;
        expected_decoded <= 0;
        buffer_owned[job.buffer] <= 1'b1;
        next_job <= next_job + 1;
        gap_count <= job_gap == 0 ? 0 : $urandom_range(job_gap, 0);
      end else if (!job_valid && next_job < job_count && !buffer_owned[next_job%NUM_LLR_BUFFERS]) begin
        if (gap_count > 0) begin
          gap_count <= gap_count - 1;
        end else begin
          present_job(next_job);
        end
      end

      // Reads stay within the job's buffer and its transmitted columns
      if (read_valid) begin
        if (!job_held || !buffer_owned[read_buffer] || read_buffer != LLRBUF_W'(active_job % NUM_LLR_BUFFERS)) begin
          $display("ERROR: read of buffer %0d not owned by the engine at cycle %0d", read_buffer,
                   cycle);
          errors <= errors + 1;
        end
        if (int'(read_column) > jobs[active_job].rows + 7) begin
          $display("ERROR: read of buffer column %0d beyond the %0d rows of job %0d", read_column,
                   jobs[active_job].rows, active_job);
          errors <= errors + 1;
        end
      end

      // The buffer is released once per job, within a few cycles of its last read
      if (read_valid) begin
        last_read_cycle <= cycle;
        if (release_count != 0) begin
          $display("ERROR: read of buffer %0d after its release at cycle %0d", read_buffer, cycle);
          errors <= errors + 1;
        end
      end
      if (release_valid && cycle - last_read_cycle > RELEASE_DELAY_MAX) begin
        $display("ERROR: release %0d cycles after the last read, more than %0d",
                 cycle - last_read_cycle, RELEASE_DELAY_MAX);
        errors <= errors + 1;
      end
      if (release_valid) begin
        if (!job_held || release_buffer != LLRBUF_W'(active_job % NUM_LLR_BUFFERS) || release_count != 0) begin
          $display("ERROR: unexpected release of buffer %0d at cycle %0d", release_buffer, cycle);
          errors <= errors + 1;
        end
        buffer_owned[release_buffer] <= 1'b0;
        release_count <= release_count + 1;
        $display("tb: job %0d released its buffer %0d cycles after acceptance", active_job,
                 cycle - accept_cycle);
      end

      // Idle means no job is held
      if (cycle > RESET_CYCLES + 2 && idle != !job_held) begin
        $display("ERROR: o_idle is %0d while a job is %0s at cycle %0d", idle,
                 job_held ? "held" : "not held", cycle);
        errors <= errors + 1;
      end

      // Hard decisions arrive in column order
      if (hard_valid && hard_ready) begin
        if (!job_held || int'(hard.column) != expected_column || hard.ctx != CTX_W'(active_job)
            || hard.payload_buffer != PAYBUF_W'(active_job % NUM_PAYLOAD_BUFFERS)
            || hard.last != (expected_column == BG2_INFO_COLUMNS - 1)) begin
          $display("ERROR: job %0d hard beat column %0d ctx %0d last %0d, expected column %0d",
                   active_job, hard.column, hard.ctx, hard.last, expected_column);
          errors <= errors + 1;
        end
        if (release_count != 1) begin
          $display("ERROR: job %0d hard beat before its buffer release", active_job);
          errors <= errors + 1;
        end
        received_bits[expected_column] <= hard.bits;
        if (hard.bits != model_memory[active_job*BG2_INFO_COLUMNS+expected_column]) begin
          $display("ERROR: job %0d column %0d differs from the model in %0d bits", active_job,
                   expected_column,
                   $countones(
                       hard.bits ^ model_memory[active_job*BG2_INFO_COLUMNS+expected_column]));
          errors <= errors + 1;
        end
        expected_column <= expected_column + 1;
      end

      // Every buffer column of the decoded codeword goes to the demapper once, in order
      if (column_valid) begin
        if (!job_held) begin
          $display("ERROR: decoded column %0d sent while no job is held at cycle %0d",
                   column.column, cycle);
          errors <= errors + 1;
        end else begin
          if (int'(column.column) != expected_decoded || int'(column.pass) != expected_pass) begin
            $display("ERROR: job %0d decoded column %0d pass %0d, expected column %0d pass %0d",
                     active_job, column.column, column.pass, expected_decoded, expected_pass);
            errors <= errors + 1;
          end
          if (int'(column.zc) != jobs[active_job].zc) begin
            $display("ERROR: job %0d decoded column %0d carries Zc %0d, expected %0d", active_job,
                     column.column, column.zc, jobs[active_job].zc);
            errors <= errors + 1;
          end
          if (expected_decoded < LLR_COLUMNS
              && column.bits != decoded_memory[active_job*LLR_COLUMNS+expected_decoded]) begin
            $display("ERROR: job %0d decoded column %0d differs from the model in %0d bits",
                     active_job, expected_decoded, $countones(
                     column.bits ^ decoded_memory[active_job*LLR_COLUMNS+expected_decoded]));
            errors <= errors + 1;
          end
        end
        if (expected_decoded == 0 && result_cycle >= 0
            && (pass_gap < 0 || cycle - result_cycle < pass_gap)) begin
          pass_gap <= cycle - result_cycle;
        end
        expected_decoded <= expected_decoded + 1;
        column_beats <= column_beats + 1;
      end

      // The result closes the job
      if (result_valid && result_ready) begin
        int wrong;
        wrong = 0;
        for (int column = 0; column < BG2_INFO_COLUMNS; column++) begin
          wrong +=
              $countones(received_bits[column] ^ truth_memory[active_job*BG2_INFO_COLUMNS+column]);
        end
        if (expected_decoded != LLR_COLUMNS || column_valid
            || int'(result.pass) != expected_pass) begin
          $display("ERROR: job %0d result of pass %0d after %0d decoded columns of pass %0d",
                   active_job, result.pass, expected_decoded, expected_pass);
          errors <= errors + 1;
        end
        expected_pass <= (expected_pass + 1) % (1 << PASS_W);
        result_cycle <= cycle;
        if (!job_held || expected_column != BG2_INFO_COLUMNS || result.ctx != CTX_W'(active_job)
            || result.payload_buffer != PAYBUF_W'(active_job % NUM_PAYLOAD_BUFFERS)) begin
          $display("ERROR: job %0d result ctx %0d after %0d hard beats", active_job, result.ctx,
                   expected_column);
          errors <= errors + 1;
        end
        if (int'(result.iterations) != jobs[active_job].iterations
            || int'(result.converged) != jobs[active_job].converged) begin
          $display("ERROR: job %0d used %0d iterations, converged %0d; model %0d, %0d", active_job,
                   result.iterations, result.converged, jobs[active_job].iterations,
                   jobs[active_job].converged);
          errors <= errors + 1;
        end
        if (jobs[active_job].float_ok != 0 && wrong != 0) begin
          $display(
              "ERROR: job %0d has %0d wrong information bits where the floating-point decoder succeeds",
              active_job, wrong);
          errors <= errors + 1;
        end
        if ((wrong == 0) != (jobs[active_job].model_ok != 0)) begin
          $display("ERROR: job %0d decode success %0d disagrees with the model", active_job,
                   wrong == 0);
          errors <= errors + 1;
        end
        truth_errors <= truth_errors + wrong;
        decode_cycles[active_job] <= cycle - accept_cycle;
        decoded_jobs <= decoded_jobs + 1;
        converged_jobs <= converged_jobs + int'(result.converged);
        $display(
            "tb: job %0d Zc %0d rows %0d limit %0d early %0d: %0d iterations, converged %0d, %0d bit errors, %0d cycles",
            active_job, jobs[active_job].zc, jobs[active_job].rows, jobs[active_job].limit,
            jobs[active_job].early_stop, result.iterations, result.converged, wrong,
            cycle - accept_cycle);
        job_held <= 1'b0;
      end
    end

    hard_ready   <= ($urandom_range(99, 0) >= hard_stall);
    result_ready <= ($urandom_range(99, 0) >= result_stall);
  end

  initial begin
    cycle = 0;
    errors = 0;
    next_job = 0;
    gap_count = 0;
    active_job = 0;
    job_valid = 1'b0;
    job_held = 1'b0;
    buffer_owned = '0;
    decoded_jobs = 0;
    converged_jobs = 0;
    expected_decoded = 0;
    expected_pass = 0;
    result_cycle = -1;
    pass_gap = -1;
    column_beats = 0;
    truth_errors = 0;
    hard_ready = 1'b1;
    result_ready = 1'b1;
    job = '0;
  end

  // Count reads served by each forwarding path
  int forwarded[4] = '{0, 0, 0, 0};

  always @(posedge clk) begin
    if (rst_n && dut.u_decoder.valid_r[2] && !dut.u_decoder.stage_r[2].hard) begin
      forwarded[dut.u_decoder.forward_select_r] <= forwarded[dut.u_decoder.forward_select_r] + 1;
    end
  end

  // Finish when every job has its result
  always @(posedge clk) begin
    if (rst_n && decoded_jobs == job_count && job_count > 0) begin
      report_timing();
      $display("tb: %0d jobs decoded, %0d converged, %0d information bit errors", decoded_jobs,
               converged_jobs, truth_errors);
      $display("tb: %0d decoded columns checked, first column of a pass at least %0d cycles after the previous result",
               column_beats, pass_gap);
      if (column_beats < decoded_jobs * LLR_COLUMNS) begin
        $display("ERROR: %0d decoded columns for %0d jobs", column_beats, decoded_jobs);
        errors++;
      end
      $display(
          "tb: %0d reads forwarded from the write-back (written 0, 1 and 2 cycles before use: %0d, %0d, %0d)",
          forwarded[1] + forwarded[2] + forwarded[3], forwarded[1], forwarded[2], forwarded[3]);
      if (errors != 0) begin
        $display("ERROR: %0d checks failed", errors);
        $fatal(1);
      end
      $display("TEST PASSED");
      $finish;
    end
  end

  // Fill the job's buffer and offer the job
  task automatic present_job(int index);
    for (int column = 0; column < LLR_COLUMNS; column++) begin
      buffer_memory[index%NUM_LLR_BUFFERS][column] = llr_memory[index*LLR_COLUMNS+column];
    end
    job_valid <= 1'b1;
    job.ctx <= CTX_W'(index);
    job.buffer <= LLRBUF_W'(index % NUM_LLR_BUFFERS);
    job.payload_buffer <= PAYBUF_W'(index % NUM_PAYLOAD_BUFFERS);
    job.zc <= ZC_W'(jobs[index].zc);
    job.ils <= ILS_W'(jobs[index].ils);
    job.rows <= ROWS_W'(jobs[index].rows);
    job.kprime <= KPRIME_W'(jobs[index].kprime);
    job.iteration_limit <= ITER_W'(jobs[index].limit);
    job.early_stop <= jobs[index].early_stop != 0;
  endtask

  // Report the cost of an iteration at Zc = 192 with all 42 rows, from a 2-iteration and
  // a 10-iteration decode of the same size without early stop, and the cost of the final
  // check from a 1-iteration decode whose only iteration changes hard decisions. The
  // worst-case decode is the slowest 10-iteration job at that size.
  task automatic report_timing();
    int single;
    int double;
    int full;
    int worst;
    single = -1;
    double = -1;
    full   = -1;
    worst  = -1;
    for (int index = 0; index < job_count; index++) begin
      if (jobs[index].zc == ZC_MAX && jobs[index].rows == BG2_ROWS) begin
        if (jobs[index].early_stop == 0) begin
          if (jobs[index].limit == 1 && single < 0) single = decode_cycles[index];
          if (jobs[index].limit == 2 && double < 0) double = decode_cycles[index];
          if (jobs[index].limit == MAX_ITERATIONS && full < 0) full = decode_cycles[index];
        end
        if (jobs[index].limit == MAX_ITERATIONS && decode_cycles[index] > worst) begin
          worst = decode_cycles[index];
        end
      end
    end
    if (worst >= 0) begin
      $display(
          "tb: worst-case decode (Zc 192, 42 rows, 10 iterations) %0d cycles from job acceptance to result, budget %0d",
          worst, DECODE_BUDGET);
      // The budget applies to the full-size engine only
      if (worst > DECODE_BUDGET && SLOTS == pbd_ldpc_pkg::STATE_SLOTS) begin
        $display("ERROR: worst-case decode takes %0d cycles, over the budget of %0d", worst,
                 DECODE_BUDGET);
        errors++;
      end
    end
    if (double >= 0 && full >= 0) begin
      $display(
          "tb: %0.1f cycles an iteration at Zc 192 with 42 rows (197 circulants, %0.1f hazard cycles)",
          real'(full - double) / 8.0, real'(full - double) / 8.0 - 197.0);
      if (single >= 0) begin
        $display(
            "tb: final parity check after an unsettled last iteration at Zc 192 with 42 rows: %0.1f cycles",
            real'(single - double) + real'(full - double) / 8.0);
      end
    end
  endtask

  // Handshake rules at the ports
  a_job_ready_low_after_reset_edge :
  assert property (@(posedge clk) !rst_n |=> !job_ready);

  a_hard_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    hard_valid && !hard_ready |=> hard_valid && $stable(
      hard
  ));

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && !result_ready |=> result_valid && $stable(
      result
  ));

  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_ready |=> job_valid && $stable(
      job
  ));

endmodule
