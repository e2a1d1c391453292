// Decoder scheduler testbench

module pbd_decsched_tb;
  import pbd_pkg::*;

  localparam int MAX_JOBS = 4096;
  localparam int SELECT_LATENCY = 6;
  localparam longint WATCHDOG_CYCLES = 3_000_000;

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic [ITER_W-1:0] iteration_limit;
  logic early_stop_disable;
  logic job_valid;
  logic job_ready;
  decode_job_t job;
  logic engine_job_valid[NUM_ENGINES];
  logic engine_job_ready[NUM_ENGINES];
  engine_job_t engine_job[NUM_ENGINES];
  logic paybuf_release_valid;
  paybuf_t paybuf_release;
  logic idle;

  pbd_decsched dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_iteration_limit     (iteration_limit),
      .i_early_stop_disable  (early_stop_disable),
      .i_job_valid           (job_valid),
      .o_job_ready           (job_ready),
      .i_job                 (job),
      .o_engine_job_valid    (engine_job_valid),
      .i_engine_job_ready    (engine_job_ready),
      .o_engine_job          (engine_job),
      .i_paybuf_release_valid(paybuf_release_valid),
      .i_paybuf_release      (paybuf_release),
      .o_idle                (idle)
  );

  // Test settings
  string test_name;
  int errors = 0;
  int release_delay_max = 0;
  bit engines_held = 1'b0;
  int engine_stall_percent = 0;
  int engine_stall_cycles = 0;

  // Job records
  int job_count = 0;
  int j_carrier[MAX_JOBS];
  int j_seq[MAX_JOBS];
  logic [31:0] j_end[MAX_JOBS];
  int j_duration[MAX_JOBS];
  int j_ctx[MAX_JOBS];
  int j_llrbuf[MAX_JOBS];
  code_t j_code[MAX_JOBS];
  longint j_push_cycle[MAX_JOBS];
  bit j_queued[MAX_JOBS];
  bit j_dispatched[MAX_JOBS];
  bit j_decoded[MAX_JOBS];
  bit j_released[MAX_JOBS];
  int j_paybuf[MAX_JOBS];
  longint j_dispatch_cycle[MAX_JOBS];
  longint j_decoded_cycle[MAX_JOBS];
  int job_by_key[int];
  int dispatch_order[$];

  // Resources as the testbench sees them
  int llrbuf_free[$];
  int ctx_free[$];
  int ctx_to_job[NUM_CONTEXTS];
  int paybuf_owner[NUM_PAYLOAD_BUFFERS];
  int seq_next[NUM_CARRIERS];
  int release_seq[NUM_CARRIERS];
  logic [31:0] last_dispatch_end[NUM_CARRIERS];
  bit carrier_dispatched[NUM_CARRIERS];
  int pending_push[$];
  int released_count = 0;
  longint wait_total = 0;
  longint wait_max = 0;

  function automatic void fail(input string message);
    $display("ERROR: %s (cycle %0d)", message, cycle);
    errors++;
  endfunction

  // Earlier end time first, wrap-safe, then the lower carrier
  function automatic bit earlier(input int first, input int second);
    int difference;
    difference = int'(j_end[first] - j_end[second]);
    if (difference != 0) return difference < 0;
    return j_carrier[first] < j_carrier[second];
  endfunction

  // Create a job and hand it to the source once it holds an LLR buffer and a context
  task automatic add_job(input int carrier, input logic [31:0] end_time, input int duration);
    int id;
    id = job_count++;
    j_carrier[id] = carrier;
    j_seq[id] = seq_next[carrier]++;
    j_end[id] = end_time;
    j_duration[id] = duration;
    j_code[id] = '0;
    j_code[id].zc = ZC_W'($urandom_range(2, 192));
    j_code[id].ils = ILS_W'($urandom_range(0, 7));
    j_code[id].rows = ROWS_W'($urandom_range(4, 42));
    j_code[id].kprime = KPRIME_W'($urandom_range(48, 1920));
    j_code[id].e_bits = E_W'($urandom);
    j_queued[id] = 1'b0;
    j_dispatched[id] = 1'b0;
    j_decoded[id] = 1'b0;
    j_released[id] = 1'b0;
    j_paybuf[id] = -1;
    job_by_key[carrier*65536+j_seq[id]] = id;
    while (llrbuf_free.size() == 0 || ctx_free.size() == 0) @(posedge clk);
    j_llrbuf[id] = llrbuf_free.pop_front();
    j_ctx[id] = ctx_free.pop_front();
    ctx_to_job[j_ctx[id]] = id;
    pending_push.push_back(id);
  endtask

  // Job source
  int source_current = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        j_queued[source_current] = 1'b1;
        j_push_cycle[source_current] = cycle;
      end
      if (!job_valid || job_ready) begin
        if (pending_push.size() > 0) begin
          int id;
          id = pending_push.pop_front();
          source_current = id;
          job.ctx <= ctx_t'(j_ctx[id]);
          job.buffer <= llrbuf_t'(j_llrbuf[id]);
          job.end_time <= j_end[id];
          job.carrier <= carrier_t'(j_carrier[id]);
          job.code <= j_code[id];
          job_valid <= 1'b1;
        end else begin
          job_valid <= 1'b0;
        end
      end
    end
  end

  // Check a job when it appears at an engine port
  task automatic check_dispatch(input int engine, input engine_job_t presented);
    int id;
    id = ctx_to_job[presented.ctx];
    if (id < 0 || !j_queued[id] || j_dispatched[id]) begin
      fail($sformatf("engine %0d got context %0d with no waiting job", engine, presented.ctx));
      return;
    end
    j_dispatched[id] = 1'b1;
    j_dispatch_cycle[id] = cycle;
    dispatch_order.push_back(id);
    wait_total += cycle - j_push_cycle[id];
    if (cycle - j_push_cycle[id] > wait_max) wait_max = cycle - j_push_cycle[id];

    // Earliest deadline among jobs the selection has seen
    for (int other = 0; other < job_count; other++) begin
      if (other != id && j_queued[other] && !j_dispatched[other] &&
          j_push_cycle[other] <= cycle - SELECT_LATENCY && earlier(
              other, id
          )) begin
        fail($sformatf(
             "job %0d (end %h carrier %0d) sent before earlier job %0d (end %h carrier %0d)",
             id,
             j_end[id],
             j_carrier[id],
             other,
             j_end[other],
             j_carrier[other]
             ));
      end
    end

    // End-time order within a carrier
    if (carrier_dispatched[j_carrier[id]] &&
        int'(j_end[id] - last_dispatch_end[j_carrier[id]]) < 0) begin
      fail($sformatf("carrier %0d dispatched out of end-time order", j_carrier[id]));
    end
    carrier_dispatched[j_carrier[id]] = 1'b1;
    last_dispatch_end[j_carrier[id]]  = j_end[id];

    // Payload buffer ownership and job fields
    if (paybuf_owner[presented.payload_buffer] >= 0) begin
      fail($sformatf(
           "payload buffer %0d given to job %0d while job %0d holds it",
           presented.payload_buffer,
           id,
           paybuf_owner[presented.payload_buffer]
           ));
    end
    paybuf_owner[presented.payload_buffer] = id;
    j_paybuf[id] = int'(presented.payload_buffer);
    if (presented.buffer !== llrbuf_t'(j_llrbuf[id]) || presented.zc !== j_code[id].zc ||
        presented.ils !== j_code[id].ils || presented.rows !== j_code[id].rows ||
        presented.kprime !== j_code[id].kprime) begin
      fail($sformatf("job %0d fields differ at engine %0d", id, engine));
    end
    if (presented.iteration_limit !== iteration_limit ||
        presented.early_stop !== !early_stop_disable) begin
      fail($sformatf("job %0d iteration limit or early stop wrong", id));
    end
  endtask

  // Withhold ready at random so that dispatched jobs wait on the engine
  function automatic bit engine_withholds_ready();
    return engine_stall_percent > 0 && $urandom_range(99, 0) < engine_stall_percent;
  endfunction

  // Engine models: busy for the job's duration
  int engine_busy  [NUM_ENGINES];
  int engine_job_id[NUM_ENGINES];
  bit engine_seen  [NUM_ENGINES];

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    always @(posedge clk) begin
      if (!rst_n) begin
        engine_job_ready[engine] <= 1'b0;
        engine_busy[engine] = 0;
        engine_seen[engine] = 1'b0;
      end else begin
        if (engine_job_valid[engine] && !engine_seen[engine]) begin
          check_dispatch(engine, engine_job[engine]);
          engine_seen[engine] = 1'b1;
        end
        if (engine_busy[engine] > 0) begin
          engine_busy[engine]--;
          if (engine_busy[engine] == 0) begin
            j_decoded[engine_job_id[engine]] = 1'b1;
            j_decoded_cycle[engine_job_id[engine]] = cycle;
          end
        end
        if (engine_job_valid[engine] && !engine_job_ready[engine]) engine_stall_cycles++;
        if (engine_job_valid[engine] && engine_job_ready[engine]) begin
          int id;
          id = ctx_to_job[engine_job[engine].ctx];
          engine_seen[engine] = 1'b0;
          engine_job_id[engine] = id;
          engine_busy[engine] = j_duration[id];
          llrbuf_free.push_back(j_llrbuf[id]);
        end
        engine_job_ready[engine] <= (engine_busy[engine] == 0) && !engines_held &&
            !engine_withholds_ready();
      end
    end
  end

  // Output model: release payload buffers in sequence order per carrier
  int release_wait[NUM_CARRIERS];
  int release_pointer = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      paybuf_release_valid <= 1'b0;
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) release_wait[carrier] = -1;
    end else begin
      bit sent;
      sent = 1'b0;
      for (int offset = 0; offset < NUM_CARRIERS; offset++) begin
        int carrier;
        int key;
        carrier = (release_pointer + offset) % NUM_CARRIERS;
        key = carrier * 65536 + release_seq[carrier];
        if (job_by_key.exists(key)) begin
          int id;
          id = job_by_key[key];
          if (j_decoded[id] && !j_released[id]) begin
            if (release_wait[carrier] < 0)
              release_wait[carrier] = $urandom_range(0, release_delay_max);
            if (release_wait[carrier] == 0 && !sent) begin
              sent = 1'b1;
              paybuf_release <= paybuf_t'(j_paybuf[id]);
              paybuf_owner[j_paybuf[id]] = -1;
              j_released[id] = 1'b1;
              released_count++;
              ctx_to_job[j_ctx[id]] = -1;
              ctx_free.push_back(j_ctx[id]);
              release_seq[carrier]++;
              release_wait[carrier] = -1;
              release_pointer = (carrier + 1) % NUM_CARRIERS;
            end else if (release_wait[carrier] > 0) begin
              release_wait[carrier]--;
            end
          end
        end
      end
      paybuf_release_valid <= sent;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired after %0d cycles, %0d of %0d jobs released", cycle,
               released_count, job_count);
      $fatal(1);
    end
  end

  task automatic wait_all(input string phase);
    longint start;
    start = cycle;
    while (released_count != job_count) begin
      @(posedge clk);
      if (cycle - start > 1_000_000) begin
        fail($sformatf("%s: %0d of %0d jobs released", phase, released_count, job_count));
        return;
      end
    end
    repeat (20) @(posedge clk);
    if (!idle) fail($sformatf("%s: scheduler not idle at the end", phase));
    $display("%s: %0d jobs released after %0d cycles", phase, released_count, cycle - start);
  endtask

  // Sixteen jobs with ties and a wrap, sent while the engines are held
  task automatic run_edf_batch(input logic [31:0] base);
    int first;
    int expected[$];
    int carrier_end[NUM_CARRIERS];
    first = job_count;
    engines_held = 1'b1;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) carrier_dispatched[carrier] = 1'b0;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) carrier_end[carrier] = 0;
    for (int index = 0; index < NUM_LLR_BUFFERS; index++) begin
      int carrier;
      carrier = $urandom_range(0, NUM_CARRIERS - 1);
      carrier_end[carrier] += $urandom_range(1, 3);
      add_job(carrier, base + 32'(carrier_end[carrier] * 16), $urandom_range(20, 80));
    end
    repeat (100) @(posedge clk);
    for (int id = first; id < job_count; id++) expected.push_back(id);
    expected.sort() with (longint'(int'(j_end[item] - base)) * 16 + j_carrier[item]);
    dispatch_order.delete();
    engines_held = 1'b0;
    wait_all("edf batch");
    if (dispatch_order.size() != expected.size()) begin
      fail("dispatch count differs");
    end else begin
      for (int index = 0; index < expected.size(); index++) begin
        if (dispatch_order[index] != expected[index]) begin
          fail($sformatf(
               "dispatch %0d is job %0d (end %h carrier %0d), expected job %0d (end %h carrier %0d)",
               index,
               dispatch_order[index],
               j_end[dispatch_order[index]],
               j_carrier[dispatch_order[index]],
               expected[index],
               j_end[expected[index]],
               j_carrier[expected[index]]
               ));
        end
      end
    end
  endtask

  // Jobs at about 80% engine load, end times across the wrap
  task automatic run_random(input int jobs, input int delay_max);
    logic [31:0] carrier_time[NUM_CARRIERS];
    release_delay_max = delay_max;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      carrier_time[carrier] = 32'hFFF0_0000 + 32'($urandom_range(0, 4096));
    end
    for (int index = 0; index < jobs; index++) begin
      int carrier;
      carrier = $urandom_range(0, NUM_CARRIERS - 1);
      carrier_time[carrier] += 32'($urandom_range(128, 4000));
      add_job(carrier, carrier_time[carrier], $urandom_range(60, 1200));
      if ((index % 500) == 499) $display("created %0d jobs", index + 1);
      repeat ($urandom_range(0, 800)) @(posedge clk);
    end
  endtask

  // Forget every job, as after a reset
  task automatic clear_records();
    job_count = 0;
    released_count = 0;
    job_by_key.delete();
    pending_push.delete();
    dispatch_order.delete();
    source_current = -1;
    llrbuf_free.delete();
    ctx_free.delete();
    for (int buffer = 0; buffer < NUM_LLR_BUFFERS; buffer++) llrbuf_free.push_back(buffer);
    for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
      ctx_free.push_back(ctx);
      ctx_to_job[ctx] = -1;
    end
    for (int buffer = 0; buffer < NUM_PAYLOAD_BUFFERS; buffer++) paybuf_owner[buffer] = -1;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      seq_next[carrier] = 0;
      release_seq[carrier] = 0;
      carrier_dispatched[carrier] = 1'b0;
    end
    wait_total = 0;
    wait_max = 0;
    release_delay_max = 0;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "edf";
    void'($value$plusargs("engine_stall=%d", engine_stall_percent));
    $display("decsched test %s", test_name);
    iteration_limit = ITER_W'(10);
    early_stop_disable = 1'b0;
    for (int buffer = 0; buffer < NUM_LLR_BUFFERS; buffer++) llrbuf_free.push_back(buffer);
    for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
      ctx_free.push_back(ctx);
      ctx_to_job[ctx] = -1;
    end
    for (int buffer = 0; buffer < NUM_PAYLOAD_BUFFERS; buffer++) paybuf_owner[buffer] = -1;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      seq_next[carrier] = 0;
      release_seq[carrier] = 0;
      carrier_dispatched[carrier] = 1'b0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "edf": begin
        run_edf_batch(32'hF000_0000);
        $display("batch with end times across the 32-bit wrap");
        iteration_limit = ITER_W'(7);
        early_stop_disable = 1'b1;
        run_edf_batch(32'hFFFF_FFA0);
      end
      "long_burst": begin
        longint start;
        int long_job;
        start = cycle;
        // One long job forced to the limit, then four short ones of the same carrier
        add_job(0, 32'h0000_1000, 2400);
        long_job = job_count - 1;
        for (int index = 1; index <= 4; index++) begin
          add_job(0, 32'h0000_1000 + 32'(index * 64), 120);
        end
        // Other carriers fill the remaining payload buffers
        for (int index = 0; index < 12; index++) begin
          add_job(1 + (index % 3), 32'h0000_1400 + 32'(index * 40), $urandom_range(150, 600));
        end
        wait_all("long_burst");
        for (int id = long_job + 1; id <= long_job + 4; id++) begin
          if (j_decoded_cycle[id] > j_decoded_cycle[long_job]) begin
            $display("note: short job %0d finished after the long one", id);
          end
          if (j_dispatch_cycle[id] < j_dispatch_cycle[long_job]) begin
            fail($sformatf("short job %0d dispatched before the long job", id));
          end
        end
        $display(
            "long_burst: long job decoded at %0d, short jobs of its carrier at %0d %0d %0d %0d",
            j_decoded_cycle[long_job] - start, j_decoded_cycle[long_job+1] - start,
            j_decoded_cycle[long_job+2] - start, j_decoded_cycle[long_job+3] - start,
            j_decoded_cycle[long_job+4] - start);
      end
      "random": begin
        run_random(2000, 300);
        wait_all("random");
      end
      "reset": begin
        fork
          begin : traffic
            run_random(400, 300);
          end
        join_none
        while (released_count < 40) @(posedge clk);
        $display("reset with %0d jobs created, %0d released", job_count, released_count);
        disable traffic;
        rst_n <= 1'b0;
        @(posedge clk);
        repeat (4) begin
          @(posedge clk);
          if (job_ready || engine_job_valid[0] || engine_job_valid[1]) begin
            fail("a handshake is offered after a reset edge");
          end
        end
        clear_records();
        rst_n <= 1'b1;
        // Offer a job in the first cycle after reset
        add_job(2, 32'h0000_0100, 50);
        wait_all("first job after reset");
        run_edf_batch(32'h8000_0000);
      end
      default: begin
        $display("ERROR: unknown test %s", test_name);
        $fatal(1);
      end
    endcase

    for (int id = 0; id < job_count; id++) begin
      if (!j_released[id]) fail($sformatf("job %0d never finished", id));
    end
    $display("jobs %0d, mean wait in queue %0d cycles, longest %0d cycles", job_count,
             wait_total / (job_count > 0 ? job_count : 1), wait_max);
    if (engine_stall_percent > 0) begin
      $display("engine backpressure: %0d cycles with a dispatched job waiting",
               engine_stall_cycles);
      if (engine_stall_cycles == 0) fail("no dispatched job waited on an engine");
    end
    if (errors != 0) begin
      $display("ERROR: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
