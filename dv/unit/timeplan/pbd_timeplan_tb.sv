// Time plan engine testbench

module pbd_timeplan_tb;

  import pbd_pkg::*;

  // Rules restated from the specification
  localparam longint unsigned FAR_TICKS = 64'h4000_0000;
  localparam int LEAD_SAMPLES = 76;
  localparam int TAIL_SAMPLES = 76;
  localparam int CAPACITY_WINDOW = 18200;
  localparam int CAPACITY_LIMIT = 21200;
  localparam int PENDING = 2;
  localparam int ITERATIONS = 10;
  localparam int HAZARD = 20;
  localparam int LOAD_CRC = 200;
  localparam longint unsigned FRAME_PERIOD = 614400;
  localparam longint unsigned FRAME_ZERO = 64'h0000_0002_0000_0000;

  typedef struct {
    bit accept;
    status_e status;
    burst_t burst;
    bit rate_ack;
    rate_change_t rate;
    int cost;
  } expect_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // Configuration and time
  logic enable;
  logic [AXI_ADDR_W-1:0] desc_base;
  logic [4:0] desc_size_log2;
  logic [31:0] desc_producer;
  logic [31:0] desc_consumer;
  logic [4:0] report_size_log2;
  logic [31:0] report_consumer;
  logic [31:0] setup_margin;
  logic [31:0] frame_period;
  time_t frame_reference;
  logic [UW_ENTRIES-1:0][7:0] uw_length;
  time_t stream_time[NUM_CARRIERS];
  logic time_valid;

  // AXI read channels
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  // Results
  logic burst_valid;
  burst_t burst;
  logic rate_valid;
  logic rate_ready;
  rate_change_t rate;
  logic outcome_valid;
  logic outcome_ready;
  outcome_t outcome;
  logic release_valid;
  ctx_t release_ctx;
  logic [NUM_CONTEXTS-1:0] pool_open;
  logic read_error;
  logic idle;

  pbd_timeplan u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_enable           (enable),
      .i_desc_base        (desc_base),
      .i_desc_size_log2   (desc_size_log2),
      .i_desc_producer    (desc_producer),
      .o_desc_consumer    (desc_consumer),
      .i_report_size_log2 (report_size_log2),
      .i_report_consumer  (report_consumer),
      .i_setup_margin     (setup_margin),
      .i_frame_period     (frame_period),
      .i_frame_reference  (frame_reference),
      .i_uw_length        (uw_length),
      .m_axi_arvalid      (arvalid),
      .m_axi_arready      (arready),
      .m_axi_arid         (arid),
      .m_axi_araddr       (araddr),
      .m_axi_arlen        (arlen),
      .m_axi_arsize       (arsize),
      .m_axi_arburst      (arburst),
      .m_axi_arlock       (arlock),
      .m_axi_arcache      (arcache),
      .m_axi_arprot       (arprot),
      .m_axi_arqos        (arqos),
      .m_axi_rvalid       (rvalid),
      .m_axi_rready       (rready),
      .m_axi_rid          (rid),
      .m_axi_rdata        (rdata),
      .m_axi_rresp        (rresp),
      .m_axi_rlast        (rlast),
      .i_stream_time      (stream_time),
      .i_time_valid       (time_valid),
      .o_burst_valid      (burst_valid),
      .o_burst            (burst),
      .o_rate_valid       (rate_valid),
      .i_rate_ready       (rate_ready),
      .o_rate             (rate),
      .o_outcome_valid    (outcome_valid),
      .i_outcome_ready    (outcome_ready),
      .o_outcome          (outcome),
      .i_ctx_release_valid(release_valid),
      .i_ctx_release      (release_ctx),
      .i_pool_open        (pool_open),
      .o_read_error       (read_error),
      .o_idle             (idle)
  );

  pbd_timeplan_tb_memory u_memory (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast)
  );

  // Test state
  string test_name;
  longint unsigned cycle;
  longint unsigned cycle_limit;
  logic [255:0] desc_store[int];
  status_e intent[int];
  int results_seen;
  int outcomes_seen;
  int bursts_seen;
  int releases_done;
  int fetched;
  int read_errors;
  logic arvalid_before;
  logic reset_before;
  logic enable_before;
  int status_count[16];
  rate_change_t rate_queue[$];
  rate_change_t rate_sent[$];
  int held[$];
  int outcome_ready_percent;
  int rate_ready_percent;
  int slow_reports;
  int report_step;
  int max_load;
  longint unsigned first_fetch_cycle;
  longint unsigned last_result_cycle;

  // Reference state
  bit ref_base_enable[NUM_CARRIERS];
  int ref_base_k[NUM_CARRIERS];
  int ref_count[NUM_CARRIERS];
  longint unsigned ref_pend_time[NUM_CARRIERS][PENDING];
  bit ref_pend_enable[NUM_CARRIERS][PENDING];
  int ref_pend_k[NUM_CARRIERS][PENDING];
  bit ref_last_valid[NUM_CARRIERS];
  longint unsigned ref_last_end[NUM_CARRIERS];
  longint unsigned ref_last_edge[NUM_CARRIERS];
  int ref_seq[NUM_CARRIERS];
  bit live[int];
  logic [31:0] live_end[int];
  int live_cost[int];
  int bg2_weight[42];
  int carrier_k[NUM_CARRIERS];
  int decisions[$];
  int allocations[NUM_CONTEXTS];
  int close_delay_max;
  bit close_pending[NUM_CONTEXTS];
  longint unsigned close_at[NUM_CONTEXTS];

  function automatic void fail(input string message);
    $display("ERROR: %s", message);
    $fatal(1);
  endfunction

  // Reference: NR code parameters
  function automatic int lifting_set(input int z);
    int bases[8] = '{2, 3, 5, 7, 9, 11, 13, 15};
    for (int set = 0; set < 8; set++) begin
      for (int shift = 0; shift < 8; shift++) begin
        if ((bases[set] << shift) == z) return set;
      end
    end
    return -1;
  endfunction

  function automatic int circulants_upto(input int rows);
    int total = 0;
    for (int row = 0; row < rows; row++) total += bg2_weight[row];
    return total;
  endfunction

  function automatic void reference_code(input int payload, input int symbols, input int qm,
                                         output code_t code, output bit rate_ok, output int cost);
    int kprime, kb, zc, ils, filler, ncb, e, span, clast, rows;
    kprime = payload + 24;
    kb = (kprime > 640) ? 10 : (kprime > 560) ? 9 : (kprime > 192) ? 8 : 6;
    zc = 0;
    ils = 0;
    for (int z = 2; z <= 192; z++) begin
      if (zc == 0 && lifting_set(z) >= 0 && kb * z >= kprime) begin
        zc  = z;
        ils = lifting_set(z);
      end
    end
    if (zc == 0) zc = 192;
    filler = 10 * zc - kprime;
    ncb = 50 * zc;
    e = symbols * qm;
    span = (e + filler < ncb) ? e + filler : ncb;
    clast = 2 + (span + zc - 1) / zc - 1;
    rows = (clast - 9 > 4) ? clast - 9 : 4;
    rate_ok = 10 * kprime <= 9 * e;
    code.payload_bits = KPRIME_W'(payload);
    code.kprime = KPRIME_W'(kprime);
    code.zc = ZC_W'(zc);
    code.ils = ILS_W'(ils);
    code.filler = KPRIME_W'(filler);
    code.e_bits = E_W'(e);
    code.ncb = NCB_W'(ncb);
    code.rows = ROWS_W'(rows);
    code.qm = 3'(qm);
    cost = ITERATIONS * (circulants_upto(rows) + HAZARD) + LOAD_CRC;
  endfunction

  // Reference: the decision for one descriptor
  function automatic expect_t reference_decide(input logic [255:0] d, input int index,
                                               input bit enabled_at_decision);
    expect_t result;
    logic [7:0] b[32];
    int carrier, retired, k, total, pilot_blocks, uw, qm, load, cost;
    bit invalid, enabled, rate_ok;
    longint unsigned start, stream, window, ending, region_end;
    code_t code;

    for (int i = 0; i < 32; i++) b[i] = d[8*i+:8];
    carrier = int'(b[1][2:0]);
    stream = stream_time[carrier];
    start = d[191:128];
    result.accept = 1'b0;
    result.rate_ack = 1'b0;
    result.status = STATUS_INVALID;
    result.burst = '0;
    result.rate = '0;
    result.cost = 0;
    if (b[0] != 8'h01 && b[0] != 8'h02) return result;

    // Decided with enable clear: every carrier is disabled and the state stays clear
    if (!enabled_at_decision) return result;

    retired = 0;
    for (int j = 0; j < ref_count[carrier]; j++) begin
      if (ref_pend_time[carrier][j] <= stream) retired = j + 1;
    end

    if (b[0] == 8'h01) begin
      int payload, symbols, pitch, pilot_length;
      payload = {b[11], b[10]};
      symbols = {b[13], b[12]};
      pitch = {b[9], b[8]};
      pilot_length = b[7];
      invalid = 1'b0;
      if (b[1] >= 8 || b[4] > 2 || b[5] >= 16 || b[6] >= 8) invalid = 1'b1;
      if (pilot_length == 0 || pilot_length > 15) invalid = 1'b1;
      if (pitch == 0 || pitch > 256) invalid = 1'b1;
      if (payload < 24 || payload > 1896) invalid = 1'b1;
      if (symbols == 0 || symbols > 16383) invalid = 1'b1;
      if (b[14] != 0 || b[15] != 0 || d[255:192] != 0) invalid = 1'b1;
      uw = uw_length[b[6][2:0]];
      if (uw < 32 || uw > 128) invalid = 1'b1;
      if (pitch > 2 * uw) invalid = 1'b1;
      qm = (b[4] == 0) ? 2 : (b[4] == 1) ? 3 : 4;
      reference_code((payload <= 1896) ? payload : 1896, symbols, qm, code, rate_ok, cost);
      if (!rate_ok) invalid = 1'b1;
      pilot_blocks = (pitch == 0) ? 0 : (symbols + pitch - 1) / pitch;
      if (pilot_blocks > 255) invalid = 1'b1;
      total = uw + symbols + pilot_blocks * pilot_length;
      if (total < 128) invalid = 1'b1;

      // Rate in force at the start time
      enabled = ref_base_enable[carrier];
      k = ref_base_k[carrier];
      for (int j = 0; j < ref_count[carrier]; j++) begin
        if (ref_pend_time[carrier][j] <= start) begin
          enabled = ref_pend_enable[carrier][j];
          k = ref_pend_k[carrier][j];
        end
      end
      if (!enabled) invalid = 1'b1;
      if (((start - frame_reference) & ((64'd1 << k) - 1)) != 0) invalid = 1'b1;
      if (start > stream + FAR_TICKS) invalid = 1'b1;

      window = start - (longint'(LEAD_SAMPLES) << k);
      ending = start + (longint'(2 * total - 2) << k);
      region_end = ending + (longint'(TAIL_SAMPLES) << k);

      load = cost;
      foreach (live[context_index]) begin
        int difference;
        difference = int'(live_end[context_index] - ending[31:0]);
        if (difference >= -CAPACITY_WINDOW && difference <= CAPACITY_WINDOW) begin
          load += live_cost[context_index];
        end
      end

      if (invalid && $test$plusargs("debug")) begin
        $display(
            "invalid %0d: carrier %0d enabled %0d k %0d grid %0d far %0d rate %0d total %0d pb %0d uw %0d pitch %0d",
            index, carrier, enabled, k, ((start - frame_reference) & ((64'd1 << k) - 1)),
            start > stream + FAR_TICKS, rate_ok, total, pilot_blocks, uw, pitch);
      end
      if (invalid) begin
        result.status = STATUS_INVALID;
      end else if (window <= stream + setup_margin) begin
        result.status = STATUS_LATE;
      end else if (ref_last_valid[carrier] && start <= ref_last_end[carrier]) begin
        result.status = STATUS_OVERLAP;
      end else begin
        bit crossing = 1'b0;
        for (int j = 0; j < ref_count[carrier]; j++) begin
          if (window < ref_pend_time[carrier][j] && ref_pend_time[carrier][j] <= region_end)
            crossing = 1'b1;
        end
        if (crossing) begin
          result.status = STATUS_OVERLAP;
        end else if (load > CAPACITY_LIMIT) begin
          result.status = STATUS_OVER_CAPACITY;
        end else begin
          result.accept = 1'b1;
          if (load > max_load) max_load = load;
        end
      end

      if (result.accept) begin
        result.cost = cost;
        result.burst.carrier = carrier_t'(carrier);
        result.burst.seq_number = 16'(ref_seq[carrier]);
        result.burst.tag = {b[3], b[2]};
        result.burst.desc_index = 32'(index);
        result.burst.rate_k = 3'(k);
        result.burst.start_time = start[31:0];
        result.burst.window_start = window[31:0];
        result.burst.end_time = ending[31:0];
        result.burst.sample_end = region_end[31:0];
        result.burst.sample_count = 16'(2 * total + 151);
        result.burst.modulation = modulation_e'(b[4][1:0]);
        result.burst.rate_index = b[5][3:0];
        result.burst.uw_index = b[6][2:0];
        result.burst.uw_length = 8'(uw);
        result.burst.pilot_pitch = 9'(pitch);
        result.burst.pilot_length = 4'(pilot_length);
        result.burst.data_symbols = 14'(symbols);
        result.burst.pilot_blocks = 8'(pilot_blocks);
        result.burst.total_symbols = 16'(total);
        result.burst.code = code;
        ref_last_valid[carrier] = 1'b1;
        ref_last_end[carrier] = ending;
        ref_last_edge[carrier] = region_end;
        ref_seq[carrier] += 1;
      end
    end else begin
      bit frame_start;
      int new_k;
      new_k   = b[4];
      invalid = 1'b0;
      if (b[1] >= 8 || new_k == 1 || new_k > 7) invalid = 1'b1;
      if (d[127:40] != 0 || d[255:192] != 0) invalid = 1'b1;
      frame_start = frame_period != 0 && start >= frame_reference
          && ((start - frame_reference) % frame_period) == 0;
      if (!frame_start) invalid = 1'b1;
      if (start > stream + FAR_TICKS) invalid = 1'b1;
      if (invalid) begin
        result.status = STATUS_INVALID;
      end else if (start <= stream + setup_margin) begin
        result.status = STATUS_LATE;
      end else if ((ref_last_valid[carrier] && ref_last_edge[carrier] >= start)
                   || (ref_count[carrier] > 0
                       && ref_pend_time[carrier][ref_count[carrier]-1] >= start)) begin
        result.status = STATUS_OVERLAP;
      end else if (ref_count[carrier] - retired >= PENDING) begin
        result.status = STATUS_OVER_CAPACITY;
      end else begin
        result.status = STATUS_RATE_ACK;
        result.rate_ack = 1'b1;
        result.rate.carrier = carrier_t'(carrier);
        result.rate.enable = new_k != 0;
        result.rate.rate_k = 3'(new_k);
        result.rate.effective_time = start;
      end
    end

    // Drop the changes now in force, then append an accepted one
    if (retired > 0) begin
      ref_base_enable[carrier] = ref_pend_enable[carrier][retired-1];
      ref_base_k[carrier] = ref_pend_k[carrier][retired-1];
      for (int j = 0; j + retired < ref_count[carrier]; j++) begin
        ref_pend_time[carrier][j] = ref_pend_time[carrier][j+retired];
        ref_pend_enable[carrier][j] = ref_pend_enable[carrier][j+retired];
        ref_pend_k[carrier][j] = ref_pend_k[carrier][j+retired];
      end
      ref_count[carrier] -= retired;
    end
    if (result.rate_ack) begin
      ref_pend_time[carrier][ref_count[carrier]] = start;
      ref_pend_enable[carrier][ref_count[carrier]] = b[4] != 0;
      ref_pend_k[carrier][ref_count[carrier]] = b[4];
      ref_count[carrier] += 1;
    end
    return result;
  endfunction

  // Return every carrier to disabled with no pending change and no previous burst
  function automatic void clear_schedule();
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      ref_base_enable[carrier] = 1'b0;
      ref_base_k[carrier] = 0;
      ref_count[carrier] = 0;
      ref_last_valid[carrier] = 1'b0;
    end
  endfunction

  // Compare one result with the reference
  function automatic void take_result(input bit is_burst);
    expect_t expected;
    int index;
    bit enabled_at_decision;
    index = results_seen;
    if (!desc_store.exists(index))
      fail($sformatf("result for descriptor %0d that was never written", index));
    while (decisions.size() != 0 && decisions[0] == 2) begin
      clear_schedule();
      void'(decisions.pop_front());
    end
    if (decisions.size() == 0)
      fail($sformatf("result for descriptor %0d without a decision", index));
    enabled_at_decision = decisions.pop_front() == 0;
    expected = reference_decide(desc_store[index], index, enabled_at_decision);
    if (intent.exists(
            index
        ) && intent[index] != (expected.accept ? STATUS_CRC_PASS : expected.status)) begin
      fail($sformatf(
           "descriptor %0d: reference gives %s, test intends %s",
           index,
           expected.accept ? "accept" : expected.status.name(),
           intent[index].name()
           ));
    end
    if (is_burst) begin
      burst_t got;
      got = burst;
      if (!expected.accept) begin
        fail($sformatf("descriptor %0d accepted, expected %s", index, expected.status.name()));
      end
      if (live.exists(int'(got.ctx))) fail($sformatf("context %0d allocated twice", got.ctx));
      if (pool_open[got.ctx]) begin
        fail($sformatf("context %0d allocated while the pool still holds it open", got.ctx));
      end
      expected.burst.ctx = got.ctx;
      expected.burst.gen = gen_t'(allocations[int'(got.ctx)]);
      allocations[int'(got.ctx)] += 1;
      if (got != expected.burst) begin
        $display("got      %p", got);
        $display("expected %p", expected.burst);
        fail($sformatf("descriptor %0d burst fields differ", index));
      end
      live[int'(got.ctx)] = 1'b1;
      live_end[int'(got.ctx)] = got.end_time;
      live_cost[int'(got.ctx)] = expected.cost;
      held.push_back(int'(got.ctx));
      bursts_seen += 1;
      status_count[0] += 1;
    end else begin
      outcome_t want;
      if (expected.accept)
        fail($sformatf(
             "descriptor %0d rejected with %s, expected accept", index, outcome.status.name()));
      want.ctx = '0;
      want.has_ctx = 1'b0;
      want.status = expected.status;
      want.desc_type = desc_type_e'(desc_store[index][7:0]);
      want.carrier = desc_store[index][10:8];
      want.tag = desc_store[index][31:16];
      want.desc_index = 32'(index);
      if (outcome != want) begin
        $display("got      %p", outcome);
        $display("expected %p", want);
        fail($sformatf("descriptor %0d outcome differs", index));
      end
      if (expected.rate_ack) rate_queue.push_back(expected.rate);
      outcomes_seen += 1;
      status_count[int'(expected.status)] += 1;
    end
    results_seen += 1;
    last_result_cycle = cycle;
  endfunction

  // Watch the outputs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      fail($sformatf(
           "watchdog: cycle limit %0d reached, %0d written, %0d fetched, %0d decided, %0d held",
           cycle_limit,
           desc_producer,
           fetched,
           results_seen,
           held.size()
           ));
    end
    reset_before <= rst_n;
    if (!rst_n) begin
      if (!reset_before && (arvalid || rready || burst_valid || outcome_valid || rate_valid)) begin
        if (cycle > 2) fail("output valid or rready high after a reset edge");
      end
    end else begin
      if (enable_before && !enable) decisions.push_back(2);
      if (u_dut.retire) decisions.push_back(enable ? 0 : 1);
      if (outcome_valid && outcome_ready) take_result(1'b0);
      if (burst_valid) take_result(1'b1);
      if (rate_valid && rate_ready) rate_sent.push_back(rate);
      while (rate_sent.size() != 0 && rate_queue.size() != 0) begin
        if (rate_sent[0] != rate_queue[0]) begin
          fail($sformatf("rate change %p, expected %p", rate_sent[0], rate_queue[0]));
        end
        void'(rate_sent.pop_front());
        void'(rate_queue.pop_front());
      end
      if (rate_sent.size() > 1) fail("rate change sent to the ingest without an acknowledgement");
      if (read_error) read_errors += 1;
      if (arvalid && !arvalid_before && !enable_before) fail("read issued while disabled");
      arvalid_before <= arvalid;
      enable_before  <= enable;
      if (arvalid && arready) begin
        fetched += (int'(arlen) + 1) / 2;
        if (first_fetch_cycle == 0) first_fetch_cycle = cycle;
        if (fetched - int'(report_consumer) > (1 << report_size_log2)) begin
          fail($sformatf(
               "fetched %0d descriptors with report consumer %0d and %0d slots",
               fetched,
               report_consumer,
               1 << report_size_log2
               ));
        end
        if (fetched - results_seen - (outcome_valid ? 1 : 0) > NUM_CONTEXTS - held.size()) begin
          fail($sformatf(
               "fetched %0d, decided %0d, %0d contexts held", fetched, results_seen, held.size()));
        end
      end
    end
  end

  always @(posedge clk)
    if ($test$plusargs("debug") && rst_n) begin
      if (u_dut.allocate) $display("%0d allocate %0d", cycle, u_dut.next_context);
      if (release_valid) $display("%0d release %0d", cycle, release_ctx);
    end

  // Pool model: a context opens with its burst and closes when the pool has walked its release,
  // which can come a while after the context release
  always @(posedge clk) begin
    if (!rst_n) begin
      pool_open <= '0;
      foreach (close_pending[index]) close_pending[index] = 1'b0;
    end else begin
      for (int index = 0; index < NUM_CONTEXTS; index++) begin
        if (close_pending[index] && cycle >= close_at[index]) begin
          pool_open[index] <= 1'b0;
          close_pending[index] = 1'b0;
        end
      end
      if (burst_valid) pool_open[burst.ctx] <= 1'b1;
    end
  end

  function automatic int closing_count();
    int count = 0;
    foreach (close_pending[index]) count += int'(close_pending[index]);
    return count;
  endfunction

  // Random ready on the outcome and rate outputs, report ring consumer
  always @(negedge clk) begin
    outcome_ready <= $urandom_range(99) < outcome_ready_percent;
    rate_ready <= $urandom_range(99) < rate_ready_percent;
    if (!rst_n) begin
      report_consumer <= '0;
    end else if (slow_reports == 0) begin
      report_consumer <= 32'(outcomes_seen + releases_done);
    end else if (cycle % slow_reports == 0 && int'(report_consumer) < outcomes_seen + releases_done) begin
      report_consumer <= report_consumer + 1;
    end
  end

  // Descriptor builders
  function automatic logic [255:0] burst_desc(
      input int carrier, input int tag, input int modulation, input int rate_index,
      input int uw_index, input int pilot_length, input int pitch, input int payload,
      input int symbols, input longint unsigned start);
    logic [255:0] d;
    d = '0;
    d[7:0] = 8'h01;
    d[15:8] = 8'(carrier);
    d[31:16] = 16'(tag);
    d[39:32] = 8'(modulation);
    d[47:40] = 8'(rate_index);
    d[55:48] = 8'(uw_index);
    d[63:56] = 8'(pilot_length);
    d[79:64] = 16'(pitch);
    d[95:80] = 16'(payload);
    d[111:96] = 16'(symbols);
    d[191:128] = start;
    return d;
  endfunction

  function automatic logic [255:0] rate_desc(input int carrier, input int tag, input int k,
                                             input longint unsigned effective);
    logic [255:0] d;
    d = '0;
    d[7:0] = 8'h02;
    d[15:8] = 8'(carrier);
    d[31:16] = 16'(tag);
    d[39:32] = 8'(k);
    d[191:128] = effective;
    return d;
  endfunction

  // Rate in force for stimulus, read from the reference schedule
  function automatic int stimulus_k(input int carrier, input longint unsigned value);
    int k = ref_base_enable[carrier] ? ref_base_k[carrier] : 2;
    for (int j = 0; j < ref_count[carrier]; j++) begin
      if (ref_pend_time[carrier][j] <= value && ref_pend_enable[carrier][j])
        k = ref_pend_k[carrier][j];
    end
    return k;
  endfunction

  function automatic longint unsigned align_grid(input longint unsigned value);
    return value - (value - FRAME_ZERO) % 128;
  endfunction

  function automatic longint unsigned frame_start(input int frame);
    return FRAME_ZERO + longint'(frame) * FRAME_PERIOD;
  endfunction

  // Symbols of a burst as the specification counts them
  function automatic int burst_span_ticks(input int uw, input int symbols, input int pitch,
                                          input int pilot_length, input int k);
    int total;
    total = uw + symbols + ((symbols + pitch - 1) / pitch) * pilot_length;
    return (2 * total - 2) << k;
  endfunction

  // Write one descriptor when the ring has room
  task automatic write_desc(input logic [255:0] d, input status_e intended = STATUS_NO_DETECT);
    longint unsigned address;
    while (desc_producer - desc_consumer >= (32'd1 << desc_size_log2)) @(negedge clk);
    address = desc_base + 32 * longint'(desc_producer & ((32'd1 << desc_size_log2) - 1));
    u_memory.write_word(address, d[127:0]);
    u_memory.write_word(address + 16, d[255:128]);
    desc_store[int'(desc_producer)] = d;
    if (intended != STATUS_NO_DETECT) intent[int'(desc_producer)] = intended;
    @(negedge clk);
    desc_producer <= desc_producer + 1;
    @(negedge clk);
  endtask

  // Wait until every written descriptor has its result
  task automatic wait_quiet();
    while (results_seen != int'(desc_producer) || rate_queue.size() != 0 || rate_sent.size() != 0
           || outcome_valid || rate_valid) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
  endtask

  // Release the oldest contexts, each closed by the pool model after close_delay cycles or, when
  // close_delay is negative, after a random delay up to close_delay_max
  task automatic release_oldest(input int count, input int close_delay = -1);
    for (int n = 0; n < count && held.size() != 0; n++) begin
      int context_index;
      context_index = held.pop_front();
      live.delete(context_index);
      close_pending[context_index] = 1'b1;
      close_at[context_index] = cycle +
          longint'(close_delay >= 0 ? close_delay : $urandom_range(close_delay_max));
      release_valid <= 1'b1;
      release_ctx   <= ctx_t'(context_index);
      releases_done += 1;
      @(negedge clk);
    end
    release_valid <= 1'b0;
    @(negedge clk);
  endtask

  task automatic set_stream(input longint unsigned value);
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) stream_time[carrier] = value;
  endtask

  task automatic reset_reference();
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      ref_base_enable[carrier] = 1'b0;
      ref_base_k[carrier] = 0;
      ref_count[carrier] = 0;
      ref_last_valid[carrier] = 1'b0;
      ref_seq[carrier] = 0;
    end
    live.delete();
    held.delete();
    rate_queue.delete();
    rate_sent.delete();
    decisions.delete();
    foreach (allocations[index]) allocations[index] = 0;
    desc_store.delete();
    intent.delete();
    results_seen = 0;
    outcomes_seen = 0;
    releases_done = 0;
    fetched = 0;
  endtask

  task automatic apply_reset(input int cycles = 5);
    rst_n <= 1'b0;
    release_valid <= 1'b0;
    desc_producer <= '0;
    repeat (cycles) @(negedge clk);
    reset_reference();
    rst_n <= 1'b1;
    @(negedge clk);
  endtask

  // Enable carriers at the rates given, effective at a frame start, then move time past it
  task automatic start_carriers(input int first, input int last, input int k_first, input int frame,
                                input int k_step = 1);
    for (int carrier = first; carrier <= last; carrier++) begin
      int k = k_first + k_step * (carrier - first);
      if (k > 7) k = 7;
      carrier_k[carrier] = k;
      write_desc(rate_desc(carrier, 16'h0100 + carrier, k, frame_start(frame)), STATUS_RATE_ACK);
    end
    wait_quiet();
    set_stream(frame_start(frame) + 1024);
  endtask

  // Write valid bursts over six carriers, far enough apart to be accepted
  task automatic run_valid_bursts(input int count, input longint unsigned first_start,
                                  input status_e intended = STATUS_CRC_PASS);
    longint unsigned start[NUM_CARRIERS];
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      start[carrier] = first_start - (first_start - FRAME_ZERO) % 128;
    end
    for (int n = 0; n < count; n++) begin
      int carrier = n % 6;
      int k = carrier_k[carrier];
      int symbols = 150 + int'($urandom_range(400));
      write_desc(
          burst_desc(
          carrier, n, n % 3, 0, 2, 2, 64, 24 + int'($urandom_range(150)), symbols, start[carrier]),
          intended);
      start[carrier] += longint'(burst_span_ticks(64, symbols, 64, 2, k)) + (longint'(40000) << k);
    end
  endtask

  // Check every field and the check order
  task automatic test_checks();
    longint unsigned now, base;
    longint unsigned next[NUM_CARRIERS];
    int span;
    start_carriers(0, 5, 2, 3);
    now = stream_time[0];
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) next[carrier] = now + 200000;

    $display("checks: field checks");
    base = next[0];
    write_desc(burst_desc(0, 1, 0, 0, 2, 2, 64, 200, 300, base), STATUS_CRC_PASS);
    base += 100000;
    begin
      logic [255:0] d;
      d = burst_desc(0, 2, 0, 0, 2, 2, 64, 200, 300, base);
      d[7:0] = 8'h00;
      write_desc(d, STATUS_INVALID);
      d[7:0] = 8'h03;
      write_desc(d, STATUS_INVALID);
      d = burst_desc(0, 3, 0, 0, 2, 2, 64, 200, 300, base);
      d[15:8] = 8'h08;
      write_desc(d, STATUS_INVALID);
      d = burst_desc(0, 4, 0, 0, 2, 2, 64, 200, 300, base);
      d[119:112] = 8'h01;
      write_desc(d, STATUS_INVALID);
      d = burst_desc(0, 5, 0, 0, 2, 2, 64, 200, 300, base);
      d[200] = 1'b1;
      write_desc(d, STATUS_INVALID);
      d = burst_desc(0, 6, 0, 0, 2, 2, 64, 200, 300, base);
      d[255] = 1'b1;
      write_desc(d, STATUS_INVALID);
    end
    write_desc(burst_desc(0, 7, 3, 0, 2, 2, 64, 200, 300, base), STATUS_INVALID);
    write_desc(burst_desc(0, 8, 0, 16, 2, 2, 64, 200, 300, base), STATUS_INVALID);
    write_desc(burst_desc(0, 9, 0, 0, 8, 2, 64, 200, 300, base), STATUS_INVALID);
    write_desc(burst_desc(0, 10, 0, 0, 2, 0, 64, 200, 300, base), STATUS_INVALID);
    write_desc(burst_desc(0, 11, 0, 0, 2, 16, 64, 200, 300, base), STATUS_INVALID);
    write_desc(burst_desc(0, 12, 0, 0, 2, 2, 0, 200, 300, base), STATUS_INVALID);
    write_desc(burst_desc(0, 13, 0, 0, 0, 2, 257, 200, 300, base), STATUS_INVALID);
    write_desc(burst_desc(0, 14, 0, 0, 2, 2, 129, 200, 300, base), STATUS_INVALID);
    write_desc(burst_desc(0, 15, 0, 0, 2, 2, 64, 23, 300, base), STATUS_INVALID);
    write_desc(burst_desc(0, 16, 0, 0, 2, 2, 64, 1897, 3000, base), STATUS_INVALID);
    write_desc(burst_desc(0, 17, 0, 0, 2, 2, 64, 200, 0, base), STATUS_INVALID);
    write_desc(burst_desc(0, 18, 0, 0, 2, 2, 64, 200, 16384, base), STATUS_INVALID);
    write_desc(burst_desc(0, 19, 0, 0, 2, 2, 64, 1896, 1066, base), STATUS_INVALID);
    write_desc(burst_desc(0, 20, 0, 0, 4, 1, 64, 24, 93, base), STATUS_INVALID);
    write_desc(burst_desc(0, 21, 0, 0, 5, 2, 64, 200, 300, base), STATUS_INVALID);
    write_desc(burst_desc(0, 22, 0, 0, 0, 1, 1, 24, 256, base), STATUS_INVALID);
    write_desc(burst_desc(6, 23, 0, 0, 2, 2, 64, 200, 300, base), STATUS_INVALID);
    write_desc(burst_desc(1, 24, 0, 0, 2, 2, 64, 200, 300, base + 4), STATUS_INVALID);
    write_desc(burst_desc(0, 25, 0, 0, 2, 2, 64, 200, 300, now + FAR_TICKS + 4), STATUS_INVALID);

    $display("checks: limits that pass");
    write_desc(burst_desc(0, 30, 0, 0, 2, 2, 128, 200, 300, base), STATUS_CRC_PASS);
    base += 200000;
    write_desc(burst_desc(0, 31, 0, 0, 2, 2, 64, 24, 300, base), STATUS_CRC_PASS);
    base += 200000;
    write_desc(burst_desc(0, 32, 0, 0, 2, 2, 64, 1896, 1067, base), STATUS_CRC_PASS);
    base += 200000;
    write_desc(burst_desc(0, 33, 0, 0, 4, 1, 64, 24, 94, base), STATUS_CRC_PASS);
    base += 200000;
    write_desc(burst_desc(0, 34, 2, 15, 0, 15, 1, 24, 255, base), STATUS_CRC_PASS);
    base += 200000;
    write_desc(burst_desc(0, 35, 1, 0, 2, 2, 65, 1896, 16383, base), STATUS_CRC_PASS);
    base += 800000;
    write_desc(burst_desc(1, 36, 0, 0, 2, 2, 64, 200, 300, base + 8), STATUS_CRC_PASS);
    write_desc(burst_desc(5, 37, 0, 0, 2, 2, 64, 200, 300, now + FAR_TICKS), STATUS_CRC_PASS);
    wait_quiet();

    $display("checks: late, overlap and their order");
    span = burst_span_ticks(64, 300, 64, 2, 4);
    base = now + longint'(setup_margin) + (longint'(LEAD_SAMPLES) << 3);
    write_desc(burst_desc(1, 40, 0, 0, 2, 2, 64, 200, 300, base), STATUS_LATE);
    write_desc(burst_desc(1, 41, 0, 0, 2, 0, 64, 200, 300, base), STATUS_INVALID);
    write_desc(burst_desc(1, 42, 0, 0, 2, 2, 64, 200, 300, base + 8), STATUS_OVERLAP);
    base = now + longint'(setup_margin) + (longint'(LEAD_SAMPLES) << 4) + 16;
    write_desc(burst_desc(2, 43, 0, 0, 2, 2, 64, 200, 300, base), STATUS_CRC_PASS);
    write_desc(burst_desc(2, 44, 0, 0, 2, 2, 64, 200, 300, base + span), STATUS_OVERLAP);
    write_desc(burst_desc(2, 45, 0, 0, 2, 2, 64, 200, 300, base - 16), STATUS_LATE);
    write_desc(burst_desc(2, 46, 0, 0, 2, 2, 64, 200, 300, base + span + 16), STATUS_CRC_PASS);
    write_desc(burst_desc(2, 47, 0, 0, 2, 2, 64, 200, 300, base + 2 * span + 16), STATUS_OVERLAP);
    write_desc(burst_desc(2, 48, 0, 0, 2, 2, 64, 200, 300, base + 1600000), STATUS_CRC_PASS);
    write_desc(burst_desc(2, 49, 0, 0, 2, 2, 64, 200, 300, base + 1000000), STATUS_OVERLAP);
    wait_quiet();

    $display("checks: rate change fields and order");
    write_desc(rate_desc(3, 50, 1, frame_start(6)), STATUS_INVALID);
    write_desc(rate_desc(3, 51, 8, frame_start(6)), STATUS_INVALID);
    write_desc(rate_desc(3, 52, 4, frame_start(6) + 128), STATUS_INVALID);
    begin
      logic [255:0] d;
      d = rate_desc(3, 53, 4, frame_start(6));
      d[47:40] = 8'h01;
      write_desc(d, STATUS_INVALID);
      d = rate_desc(3, 54, 4, frame_start(6));
      d[15:8] = 8'h09;
      write_desc(d, STATUS_INVALID);
    end
    write_desc(rate_desc(3, 55, 4, frame_start(3)), STATUS_LATE);
    write_desc(rate_desc(3, 56, 4, frame_start(3 + 1 + (1 << 30) / FRAME_PERIOD)), STATUS_INVALID);
    write_desc(rate_desc(3, 57, 4, frame_start(6)), STATUS_RATE_ACK);
    write_desc(rate_desc(3, 58, 5, frame_start(6)), STATUS_OVERLAP);
    write_desc(rate_desc(3, 59, 5, frame_start(5)), STATUS_OVERLAP);
    write_desc(rate_desc(3, 60, 0, frame_start(7)), STATUS_RATE_ACK);
    write_desc(rate_desc(3, 61, 6, frame_start(8)), STATUS_OVER_CAPACITY);
    write_desc(rate_desc(1, 62, 4, frame_start(4)), STATUS_OVERLAP);
    write_desc(rate_desc(0, 63, 0, frame_start(4) - FRAME_PERIOD + FRAME_PERIOD), STATUS_OVERLAP);
    wait_quiet();

    $display("checks: bursts against pending changes");
    base = frame_start(6) - 64'd20000;
    write_desc(burst_desc(3, 70, 0, 0, 2, 2, 64, 200, 300, base), STATUS_OVERLAP);
    write_desc(burst_desc(3, 71, 0, 0, 2, 2, 64, 200, 300, base - 64'd200000), STATUS_CRC_PASS);
    write_desc(burst_desc(3, 72, 0, 0, 2, 2, 64, 200, 300, frame_start(6) + 64'd20000),
               STATUS_CRC_PASS);
    write_desc(burst_desc(3, 73, 0, 0, 2, 2, 64, 200, 300, frame_start(7) + 64'd20000),
               STATUS_INVALID);
    write_desc(burst_desc(3, 74, 0, 0, 2, 2, 64, 200, 300, frame_start(7) - 64'd8000),
               STATUS_OVERLAP);
    wait_quiet();

    $display("checks: retire the changes and fill the table again");
    set_stream(frame_start(7) + 100);
    write_desc(rate_desc(3, 80, 3, frame_start(9)), STATUS_RATE_ACK);
    write_desc(rate_desc(3, 81, 2, frame_start(10)), STATUS_RATE_ACK);
    write_desc(rate_desc(3, 82, 4, frame_start(11)), STATUS_OVER_CAPACITY);
    write_desc(burst_desc(3, 83, 0, 0, 2, 2, 64, 200, 300, frame_start(9) + 64'd8000),
               STATUS_CRC_PASS);
    wait_quiet();
    release_oldest(NUM_CONTEXTS);
  endtask

  // Send random descriptors near every limit
  task automatic test_random(input int count);
    longint unsigned now;
    longint unsigned next[NUM_CARRIERS];
    int frame;
    int since_quiet;
    frame = 3;
    since_quiet = 0;
    start_carriers(0, 7, 2, frame);
    now = stream_time[0];
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++)
      next[carrier] = align_grid(now + 20000);
    for (int n = 0; n < count; n++) begin
      int carrier = int'($urandom_range(NUM_CARRIERS - 1));
      int choice = int'($urandom_range(99));
      int k = carrier_k[carrier];
      if (choice < 8) begin
        int target = frame + 1 + int'($urandom_range(3));
        write_desc(rate_desc(
                   carrier,
                   n,
                   ($urandom_range(
                       9
                   ) == 0) ? 0 : 2 + int'($urandom_range(
                       5
                   )),
                   frame_start(
                       target
                   ) + (($urandom_range(
                       9) == 0) ? 64 : 0)
                   ));
      end else if (choice < 10) begin
        logic [255:0] d;
        d = '0;
        d[7:0] = 8'($urandom_range(4));
        d[15:8] = 8'($urandom_range(9));
        d[191:128] = now + 64'($urandom_range(100000));
        write_desc(d);
      end else begin
        int modulation = ($urandom_range(19) == 0) ? 3 : int'($urandom_range(2));
        int uw_index = int'($urandom_range(7));
        int uw = (uw_length[uw_index] == 0) ? 32 : int'(uw_length[uw_index]);
        int pilot_length = ($urandom_range(29) == 0) ? 0 : 1 + int'($urandom_range(14));
        int pitch = ($urandom_range(
            9
        ) == 0) ? int'($urandom_range(
            300
        )) : 1 + int'($urandom_range(
            2 * uw - 1
        ));
        int symbols = ($urandom_range(
            9
        ) == 0) ? int'($urandom_range(
            400
        )) : 60 + int'($urandom_range(
            600
        ));
        int room = (9 * symbols * (2 + modulation)) / 10 - 24;
        int payload = ($urandom_range(
            9
        ) == 0) ? 20 + int'($urandom_range(
            1880
        )) : 24 + int'($urandom_range(
            (room > 24) ? room - 24 : 0
        ));
        longint unsigned start;
        int offset_choice = int'($urandom_range(99));
        if (offset_choice < 10) begin
          start = now + longint'(setup_margin) + (longint'(LEAD_SAMPLES) << k) +
              64'($urandom_range(3) << k) - 64'(2 << k);
        end else if (offset_choice < 20) begin
          start = next[carrier] - 64'($urandom_range(3000) << k);
        end else begin
          start = next[carrier] + 64'($urandom_range(2000) << k);
        end
        start -= (start - FRAME_ZERO) % (64'd1 << stimulus_k(carrier, start));
        if ($urandom_range(19) == 0) start += 64'($urandom_range(7));
        write_desc(burst_desc(
                   carrier,
                   n,
                   modulation,
                   int'($urandom_range(
                       15
                   )),
                   uw_index,
                   pilot_length,
                   pitch,
                   payload,
                   symbols,
                   start
                   ));
        if (pitch > 0 && uw_length[uw_index] > 0) begin
          next[carrier] = start + longint'(
              burst_span_ticks(uw_length[uw_index], symbols, pitch, pilot_length, k)) + 64'(8 << k);
        end
      end
      since_quiet += 1;
      if ($urandom_range(29) == 0 || since_quiet >= 20) begin
        since_quiet = 0;
        wait_quiet();
        if ($urandom_range(1) == 0) release_oldest(int'($urandom_range(held.size())));
        if (held.size() > 8) release_oldest(held.size() - 4);
        now = align_grid(now + 64'($urandom_range(100000)));
        if (now > frame_start(frame + 1)) frame += 1;
        set_stream(now);
        for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
          if (next[carrier] < now) next[carrier] = align_grid(now + 20000);
        end
      end
      if (n % 500 == 0) $display("random: %0d descriptors written, %0d results", n, results_seen);
    end
    wait_quiet();
    release_oldest(NUM_CONTEXTS);
  endtask

  // Run with stream time above 32 bits, a long gap and descriptors far ahead
  task automatic test_far();
    longint unsigned now, gap_start;
    int span;
    start_carriers(0, 1, 7, 3);
    now  = stream_time[0];
    span = burst_span_ticks(64, 300, 64, 2, 7);
    write_desc(
        burst_desc(
        0, 1, 0, 0, 2, 2, 64, 200, 300, now + 64'd40000 - (now + 64'd40000 - FRAME_ZERO) % 128),
        STATUS_CRC_PASS);
    wait_quiet();
    release_oldest(NUM_CONTEXTS);

    $display("far: disable carrier 0 and leave it for five seconds");
    write_desc(rate_desc(0, 2, 0, frame_start(5)), STATUS_RATE_ACK);
    wait_quiet();
    gap_start = frame_start(5 + 5000);
    set_stream(gap_start + 300);
    $display("far: stream time now %h", gap_start + 300);
    write_desc(burst_desc(0, 3, 0, 0, 2, 2, 64, 200, 300, gap_start + 64'd640000), STATUS_INVALID);
    write_desc(rate_desc(0, 4, 7, frame_start(5 + 5000 + 1)), STATUS_RATE_ACK);
    write_desc(burst_desc(0, 5, 0, 0, 2, 2, 64, 200, 300, frame_start(5 + 5000 + 1) + 64'd25600),
               STATUS_CRC_PASS);
    wait_quiet();
    set_stream(frame_start(5 + 5000 + 1) + 64'd2000000);
    now = frame_start(5 + 5000 + 1) + 64'd2000000;

    $display("far: descriptors at and beyond 2^30 ticks ahead");
    write_desc(burst_desc(0, 6, 0, 0, 2, 2, 64, 200, 300, now + FAR_TICKS), STATUS_CRC_PASS);
    write_desc(burst_desc(0, 7, 0, 0, 2, 2, 64, 200, 300, now + FAR_TICKS + 128), STATUS_INVALID);
    write_desc(burst_desc(1, 8, 0, 0, 2, 2, 64, 200, 300, now + (64'd1 << 40)), STATUS_INVALID);
    write_desc(burst_desc(1, 9, 0, 0, 2, 2, 64, 200, 300, now + (64'd1 << 32) + 256),
               STATUS_INVALID);
    write_desc(burst_desc(1, 10, 0, 0, 2, 2, 64, 200, 300, now - (64'd1 << 32) + 64'd102400),
               STATUS_LATE);
    write_desc(burst_desc(1, 11, 0, 0, 2, 2, 64, 200, 300, now + 64'd102400), STATUS_CRC_PASS);
    write_desc(rate_desc(1, 12, 5, frame_start(5 + 5000 + 1 + 1800)), STATUS_INVALID);
    write_desc(rate_desc(1, 13, 5, frame_start(5 + 5000 + 1 + 1740)), STATUS_RATE_ACK);
    wait_quiet();
    release_oldest(NUM_CONTEXTS);
  endtask

  // Change rates with bursts in flight and next-frame bursts in both ring orders
  task automatic test_rate();
    longint unsigned change;
    int span_old, span_new;
    start_carriers(0, 3, 5, 3, 0);
    change   = frame_start(5);
    span_old = burst_span_ticks(64, 300, 64, 2, 5);
    span_new = burst_span_ticks(64, 300, 64, 2, 3);

    $display("rate: change first, then bursts of both frames");
    write_desc(burst_desc(0, 1, 0, 0, 2, 2, 64, 200, 300, change - 64'd300000), STATUS_CRC_PASS);
    write_desc(rate_desc(0, 2, 3, change), STATUS_RATE_ACK);
    write_desc(burst_desc(0, 3, 0, 0, 2, 2, 64, 200, 300, change - 64'd100000), STATUS_CRC_PASS);
    write_desc(burst_desc(0, 4, 0, 0, 2, 2, 64, 200, 300, change + 64'd1000), STATUS_CRC_PASS);
    write_desc(burst_desc(0, 5, 0, 0, 2, 2, 64, 200, 300, change + 64'd1000 + 64'(span_new) + 64'd8
               ), STATUS_CRC_PASS);

    $display("rate: bursts of the next frame first, then the change");
    write_desc(burst_desc(1, 6, 0, 0, 2, 2, 64, 200, 300, change - 64'd300000), STATUS_CRC_PASS);
    write_desc(burst_desc(1, 7, 0, 0, 2, 2, 64, 200, 300, change + 64'd3200), STATUS_CRC_PASS);
    write_desc(rate_desc(1, 8, 3, change), STATUS_OVERLAP);
    write_desc(rate_desc(1, 9, 3, frame_start(6)), STATUS_RATE_ACK);
    write_desc(burst_desc(1, 10, 0, 0, 2, 2, 64, 200, 300, frame_start(6) + 64'd800),
               STATUS_CRC_PASS);

    $display("rate: a disable with a burst in flight");
    write_desc(burst_desc(2, 11, 0, 0, 2, 2, 64, 200, 300, change - 64'd200000), STATUS_CRC_PASS);
    write_desc(rate_desc(2, 12, 0, change), STATUS_RATE_ACK);
    write_desc(burst_desc(2, 13, 0, 0, 2, 2, 64, 200, 300, change + 64'd6400), STATUS_INVALID);
    write_desc(burst_desc(2, 14, 0, 0, 2, 2, 64, 200, 300, change - 64'd2048), STATUS_OVERLAP);
    wait_quiet();

    $display("rate: time passes the change");
    set_stream(change + 64'd500);
    write_desc(burst_desc(0, 15, 0, 0, 2, 2, 64, 200, 300, change + 64'd200000), STATUS_CRC_PASS);
    write_desc(burst_desc(2, 16, 0, 0, 2, 2, 64, 200, 300, change + 64'd200000), STATUS_INVALID);
    write_desc(rate_desc(2, 17, 6, frame_start(6)), STATUS_RATE_ACK);
    write_desc(burst_desc(2, 18, 0, 0, 2, 2, 64, 200, 300, frame_start(6) + 64'd6400),
               STATUS_CRC_PASS);
    wait_quiet();
    release_oldest(NUM_CONTEXTS);
    if (span_old <= 0) fail("span");
  endtask

  // Send more rate changes than the report ring holds
  task automatic test_rate_many();
    report_size_log2 = 5'd2;
    slow_reports = 40;
    start_carriers(0, 0, 2, 3);
    for (int n = 0; n < 60; n++) begin
      write_desc(rate_desc(n % 8, n, 2 + n % 6, frame_start(10 + n / 8 * 1)));
    end
    wait_quiet();
    $display("rate_many: %0d rate changes, %0d acknowledged", 61,
             status_count[int'(STATUS_RATE_ACK)]);
  endtask

  // Wrap a small ring many times
  task automatic test_wrap();
    start_carriers(0, 5, 2, 3);
    for (int round = 0; round < 8; round++) begin
      run_valid_bursts(20, stream_time[0] + 64'd100000 + 64'd40000000 * round);
      wait_quiet();
      release_oldest(NUM_CONTEXTS);
      $display("wrap: round %0d, consumer index %0d", round, desc_consumer);
    end
  endtask

  // Fill the context table and check that fetching pauses
  task automatic test_contexts();
    int fetched_before;
    start_carriers(0, 5, 2, 3);
    run_valid_bursts(40, stream_time[0] + 64'd100000);
    repeat (3000) @(negedge clk);
    $display("contexts: %0d bursts held, %0d descriptors fetched", held.size(), fetched);
    if (held.size() != NUM_CONTEXTS)
      fail($sformatf("%0d contexts held, expected all", held.size()));
    if (fetched - 6 != NUM_CONTEXTS)
      fail($sformatf("%0d descriptors fetched with the table full", fetched));
    fetched_before = fetched;
    release_oldest(3);
    repeat (500) @(negedge clk);
    if (fetched != fetched_before + 3)
      fail($sformatf("fetched %0d after three releases", fetched - fetched_before));
    release_oldest(NUM_CONTEXTS);
    wait_quiet();
    release_oldest(NUM_CONTEXTS);
  endtask

  // Release three contexts that the pool closes 200 cycles later, and check that none is taken
  // or fetched for until then
  task automatic test_contexts_closing();
    int fetched_before;
    int released[3];
    start_carriers(0, 5, 2, 3);
    run_valid_bursts(40, stream_time[0] + 64'd100000);
    repeat (3000) @(negedge clk);
    if (held.size() != NUM_CONTEXTS)
      fail($sformatf("%0d contexts held, expected all", held.size()));
    fetched_before = fetched;
    for (int n = 0; n < 3; n++) released[n] = held[n];
    release_oldest(3, 200);
    repeat (150) @(negedge clk);
    $display("contexts_closing: %0d fetched 150 cycles after three releases still open in the pool",
             fetched - fetched_before);
    if (fetched != fetched_before)
      fail($sformatf("fetched %0d before the pool closed the contexts", fetched - fetched_before));
    repeat (400) @(negedge clk);
    $display("contexts_closing: %0d fetched after the pool closed them", fetched - fetched_before);
    if (fetched != fetched_before + 3)
      fail($sformatf("fetched %0d after the pool closed three contexts", fetched - fetched_before));
    foreach (released[n]) begin
      if (!live.exists(released[n])) fail($sformatf("context %0d not taken again", released[n]));
    end
    release_oldest(NUM_CONTEXTS);
    wait_quiet();
    release_oldest(NUM_CONTEXTS);
  endtask

  // Fail one read beat and check that fetching halts
  task automatic test_read_error();
    int index;
    start_carriers(0, 5, 2, 3);
    index = int'(desc_producer) + 5;
    u_memory.error_address = desc_base + 32 * longint'(index % (1 << desc_size_log2)) + 16;
    u_memory.error_armed = 1'b1;
    run_valid_bursts(12, stream_time[0] + 64'd100000);
    repeat (3000) @(negedge clk);
    $display("read_error: %0d results, consumer %0d, %0d errors", results_seen, desc_consumer,
             read_errors);
    if (read_errors != 1) fail($sformatf("%0d read error pulses", read_errors));
    if (results_seen != index) fail($sformatf("%0d results, expected %0d", results_seen, index));
    if (int'(desc_consumer) != index)
      fail($sformatf("consumer %0d, expected %0d", desc_consumer, index));
    release_oldest(NUM_CONTEXTS);
    begin
      int settled = fetched;
      desc_producer <= desc_producer + 1;
      repeat (500) @(negedge clk);
      if (fetched != settled) fail("fetching continued after the read error");
    end
    // Forget the descriptors that will never be answered
    desc_store.delete();
  endtask

  // Clear enable in mid-run
  task automatic test_disable();
    int stopped;
    start_carriers(0, 5, 2, 3);
    run_valid_bursts(20, stream_time[0] + 64'd100000, STATUS_NO_DETECT);
    enable <= 1'b0;
    repeat (10) @(negedge clk);
    stopped = fetched;
    run_valid_bursts(10, stream_time[0] + 64'd90000000, STATUS_INVALID);
    repeat (2000) @(negedge clk);
    if (fetched != stopped) fail("fetching continued with enable clear");
    if (results_seen != fetched)
      fail($sformatf("%0d fetched but %0d decided", fetched, results_seen));
    $display("disable: fetching stopped at %0d descriptors, all decided", fetched);
    enable <= 1'b1;
    wait_quiet();
    release_oldest(NUM_CONTEXTS);
  endtask

  // Clear enable, wait for idle, enable again and start a new schedule
  task automatic test_reenable();
    longint unsigned restart;
    int waited;
    start_carriers(0, 5, 2, 3);
    $display("reenable: a burst and a rate change far ahead, then enable cleared");
    write_desc(burst_desc(2, 1, 0, 0, 2, 2, 64, 200, 300, frame_start(12)), STATUS_CRC_PASS);
    write_desc(rate_desc(1, 2, 4, frame_start(15)), STATUS_RATE_ACK);
    wait_quiet();
    release_oldest(NUM_CONTEXTS);
    enable <= 1'b0;
    time_valid <= 1'b0;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 1000) fail("not idle after enable was cleared");
    end while (!idle);
    $display("reenable: idle %0d cycles after enable was cleared", waited);

    // Take a new reference and enable again
    restart = frame_start(8);
    frame_reference <= restart;
    set_stream(restart + 64'd500);
    repeat (20) @(negedge clk);
    enable <= 1'b1;
    time_valid <= 1'b1;

    $display("reenable: every carrier disabled, no pending change, no previous burst");
    write_desc(burst_desc(0, 3, 0, 0, 2, 2, 64, 200, 300, restart + 64'd200000), STATUS_INVALID);
    write_desc(rate_desc(1, 4, 3, frame_start(10)), STATUS_RATE_ACK);
    write_desc(rate_desc(2, 5, 5, frame_start(10)), STATUS_RATE_ACK);
    wait_quiet();
    set_stream(frame_start(10) + 64'd1024);
    write_desc(burst_desc(1, 6, 0, 0, 2, 2, 64, 200, 300, frame_start(10) + 64'd6400),
               STATUS_CRC_PASS);
    write_desc(burst_desc(2, 7, 0, 0, 2, 2, 64, 200, 300, frame_start(11)), STATUS_CRC_PASS);
    write_desc(burst_desc(0, 8, 0, 0, 2, 2, 64, 200, 300, frame_start(11)), STATUS_INVALID);
    write_desc(rate_desc(1, 9, 6, frame_start(16)), STATUS_RATE_ACK);
    wait_quiet();
    release_oldest(NUM_CONTEXTS);
  endtask

  // Compare code parameters for every payload size and random symbol counts
  task automatic test_code(input int count);
    longint unsigned start[NUM_CARRIERS];
    start_carriers(0, 7, 2, 3, 0);
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++)
      start[carrier] = stream_time[0] + 64'd102400;
    for (int n = 0; n < count; n++) begin
      int carrier = n % NUM_CARRIERS;
      int k = carrier_k[carrier];
      int modulation = int'($urandom_range(2));
      int qm = 2 + modulation;
      int payload = (n < 1873) ? 24 + n : 24 + int'($urandom_range(1872));
      int minimum = (10 * (payload + 24) + 9 * qm - 1) / (9 * qm);
      int symbols = minimum + int'($urandom_range(($urandom_range(3) == 0) ? 12000 : 600));
      int pitch = 1 + int'($urandom_range(127));
      int pilot_length = 1 + int'($urandom_range(14));
      if (symbols > 16383) symbols = 16383;
      while ((symbols + pitch - 1) / pitch > 255) pitch += 16;
      if (pitch > 128) pitch = 128;
      write_desc(burst_desc(
                 carrier, n, modulation, 0, 0, pilot_length, pitch, payload, symbols, start[carrier]
                 ), STATUS_CRC_PASS);
      start[carrier] += longint'(burst_span_ticks(
          128, symbols, pitch, pilot_length, k
      )) + (longint'(40000) << k);
      if (n % 20 == 19) begin
        longint unsigned earliest;
        wait_quiet();
        release_oldest(held.size());
        earliest = start[0];
        for (int other = 1; other < NUM_CARRIERS; other++) begin
          if (start[other] < earliest) earliest = start[other];
        end
        if (earliest - stream_time[0] > 64'd1 << 28) set_stream(align_grid(earliest - 64'd200000));
      end
      if (n % 250 == 0) $display("code: %0d bursts, %0d results", n, results_seen);
    end
    wait_quiet();
    release_oldest(NUM_CONTEXTS);
  endtask

  // Run the eight-burst plan and the edges of the capacity rule
  task automatic test_capacity();
    longint unsigned start, next_start;
    int span, short_span;
    start_carriers(0, 7, 7, 3);
    span  = burst_span_ticks(64, 4800, 128, 4, 7);
    start = frame_start(4);
    $display("capacity: eight QPSK rate-1/5 Zc=192 bursts ending in the same symbol");
    for (int group = 0; group < 3; group++) begin
      for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
        write_desc(burst_desc(carrier, 16 * group + carrier, 0, 0, 2, 4, 128, 1896, 4800, start),
                   STATUS_CRC_PASS);
      end
      start += longint'(span) + 64'd128 * 256 + 64'd256;
    end
    wait_quiet();
    $display("capacity: %0d of 24 accepted, largest load %0d against %0d", bursts_seen, max_load,
             CAPACITY_LIMIT);
    if (bursts_seen != 24) fail("the eight-burst plan was not accepted");
    release_oldest(NUM_CONTEXTS);

    $display("capacity: a ninth worst-case end in the window");
    write_desc(rate_desc(0, 100, 3, frame_start(20)), STATUS_RATE_ACK);
    for (int carrier = 1; carrier < NUM_CARRIERS; carrier++) begin
      write_desc(rate_desc(carrier, 100 + carrier, 2, frame_start(20)), STATUS_RATE_ACK);
    end
    wait_quiet();
    set_stream(frame_start(20) + 64'd100);
    span  = burst_span_ticks(64, 4800, 128, 4, 2);
    start = frame_start(21);
    for (int carrier = 1; carrier < NUM_CARRIERS; carrier++) begin
      write_desc(burst_desc(carrier, 200 + carrier, 0, 0, 2, 4, 128, 1896, 4800, start),
                 STATUS_CRC_PASS);
    end
    short_span = burst_span_ticks(64, 200, 64, 4, 3);
    next_start = start + longint'(span) + 64'd800 - longint'(short_span);
    next_start -= (next_start - FRAME_ZERO) % 8;
    write_desc(burst_desc(0, 300, 0, 0, 2, 4, 64, 24, 200, next_start), STATUS_CRC_PASS);
    write_desc(burst_desc(0, 301, 0, 0, 2, 4, 64, 24, 200, next_start), STATUS_OVERLAP);
    write_desc(burst_desc(
               0, 302, 0, 0, 2, 4, 64, 24, 200, next_start + longint'(short_span) + 64'd64),
               STATUS_OVER_CAPACITY);
    $display("capacity: ends exactly at the window edge and one grid step beyond");
    write_desc(burst_desc(
               0,
               303,
               0,
               0,
               2,
               4,
               64,
               24,
               200,
               start + longint'(span) + longint'(CAPACITY_WINDOW) - longint'(short_span)
               ), STATUS_OVER_CAPACITY);
    write_desc(burst_desc(
               0,
               304,
               0,
               0,
               2,
               4,
               64,
               24,
               200,
               start + longint'(span) + longint'(CAPACITY_WINDOW) + 8 - longint'(short_span)
               ), STATUS_CRC_PASS);
    write_desc(burst_desc(
               0, 305, 0, 0, 2, 4, 64, 24, 200, next_start + longint'(short_span) + 64'd24000),
               STATUS_CRC_PASS);
    $display("capacity: a new end exactly one window before seven live ends");
    start = frame_start(22);
    for (int carrier = 1; carrier < NUM_CARRIERS; carrier++) begin
      write_desc(burst_desc(carrier, 400 + carrier, 0, 0, 2, 4, 128, 1896, 4800, start),
                 STATUS_CRC_PASS);
    end
    next_start = start + longint'(span) - longint'(CAPACITY_WINDOW) - 64'd6000 - longint'(short_span);
    write_desc(burst_desc(0, 410, 0, 0, 2, 4, 64, 24, 200, next_start), STATUS_CRC_PASS);
    next_start = start + longint'(span) - longint'(CAPACITY_WINDOW) - longint'(short_span);
    write_desc(burst_desc(0, 411, 0, 0, 2, 4, 64, 24, 200, next_start), STATUS_OVER_CAPACITY);
    wait_quiet();
    $display("capacity: status counts accepted %0d over capacity %0d", status_count[0],
             status_count[int'(STATUS_OVER_CAPACITY)]);
    if (status_count[int'(STATUS_OVER_CAPACITY)] == 0) fail("no burst was rejected over capacity");
    release_oldest(NUM_CONTEXTS);
  endtask

  // Measure back-to-back descriptors with no back-pressure
  task automatic test_throughput();
    longint unsigned start[NUM_CARRIERS];
    longint unsigned first_cycle, last_cycle;
    int first_index;
    start_carriers(0, 7, 2, 3, 0);
    release_oldest(NUM_CONTEXTS);
    u_memory.arready_percent = 100;
    u_memory.rvalid_percent = 100;
    outcome_ready_percent = 100;
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++)
      start[carrier] = stream_time[0] + 64'd102400;
    first_index = int'(desc_producer);
    for (int n = 0; n < 30; n++) begin
      int carrier = n % NUM_CARRIERS;
      longint unsigned address;
      logic [255:0] d;
      d = burst_desc(carrier, n, 0, 0, 2, 2, 64, 200, 300, start[carrier]);
      start[carrier] += longint'(burst_span_ticks(64, 300, 64, 2, 2)) + 64'd40000;
      address = desc_base + 32 * longint'((first_index + n) & ((1 << desc_size_log2) - 1));
      u_memory.write_word(address, d[127:0]);
      u_memory.write_word(address + 16, d[255:128]);
      desc_store[first_index+n] = d;
      intent[first_index+n] = STATUS_CRC_PASS;
    end
    first_cycle = cycle;
    desc_producer <= desc_producer + 30;
    @(negedge clk);
    wait_quiet();
    last_cycle = last_result_cycle;
    $display("throughput: 30 burst descriptors in %0d cycles, %0.1f cycles each",
             last_cycle - first_cycle, real'(last_cycle - first_cycle) / 30.0);
    if (last_cycle - first_cycle > 30 * 32)
      fail("descriptor throughput below 32 cycles per descriptor");
    release_oldest(NUM_CONTEXTS);

    first_index = int'(desc_producer);
    for (int n = 0; n < 8; n++) begin
      longint unsigned address;
      logic [255:0] d;
      d = rate_desc(n, n, 3, frame_start(8));
      address = desc_base + 32 * longint'((first_index + n) & ((1 << desc_size_log2) - 1));
      u_memory.write_word(address, d[127:0]);
      u_memory.write_word(address + 16, d[255:128]);
      desc_store[first_index+n] = d;
      intent[first_index+n] = STATUS_RATE_ACK;
    end
    rate_ready_percent = 100;
    first_cycle = cycle;
    desc_producer <= desc_producer + 8;
    @(negedge clk);
    wait_quiet();
    $display("throughput: 8 rate-change descriptors in %0d cycles, %0.1f cycles each",
             last_result_cycle - first_cycle, real'(last_result_cycle - first_cycle) / 8.0);
  endtask

  // Reset in the middle of traffic, then start a fresh ring
  task automatic test_reset();
    start_carriers(0, 5, 2, 3);
    run_valid_bursts(20, stream_time[0] + 64'd100000);
    repeat (37) @(negedge clk);
    $display("reset: one-cycle reset with %0d of %0d decided", results_seen, desc_producer);
    apply_reset(1);
    start_carriers(0, 5, 2, 5);
    run_valid_bursts(30, stream_time[0] + 64'd100000);
    wait_quiet();
    release_oldest(NUM_CONTEXTS);
  endtask

  initial begin
    int count;
    string cases;
    int file;
    if (!$value$plusargs("test=%s", test_name)) test_name = "checks";
    if (!$value$plusargs("cases=%s", cases)) cases = "build/timeplan/cases";
    if (!$value$plusargs("count=%d", count)) count = 2000;
    if (!$value$plusargs("close_delay=%d", close_delay_max)) close_delay_max = 0;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 2000000;
    if (!$value$plusargs("outcome_ready=%d", outcome_ready_percent)) outcome_ready_percent = 60;
    if (!$value$plusargs("rate_ready=%d", rate_ready_percent)) rate_ready_percent = 50;
    if (!$value$plusargs("arready=%d", u_memory.arready_percent)) u_memory.arready_percent = 70;
    if (!$value$plusargs("rvalid=%d", u_memory.rvalid_percent)) u_memory.rvalid_percent = 70;
    $display("test %s", test_name);

    // Read the BG2 row weights
    file = $fopen({cases, "/bg2_row_weights.hex"}, "r");
    if (file == 0) fail({"cannot open ", cases, "/bg2_row_weights.hex"});
    for (int row = 0; row < 42; row++) begin
      if ($fscanf(file, "%h", bg2_weight[row]) != 1) fail("short BG2 weight file");
    end
    $fclose(file);

    cycle = 0;
    read_errors = 0;
    max_load = 0;
    slow_reports = 0;
    first_fetch_cycle = 0;
    foreach (status_count[i]) status_count[i] = 0;
    enable = 1'b1;
    desc_base = (test_name == "wrap") ? 64'h0000_0001_0000_0F80 : 64'h0000_0001_0000_0F00;
    desc_size_log2 = (test_name == "wrap") ? 5'd3 : 5'd6;
    report_size_log2 = 5'd8;
    setup_margin = 32'd2000;
    frame_period = 32'(FRAME_PERIOD);
    frame_reference = FRAME_ZERO;
    uw_length = {8'd40, 8'd100, 8'd0, 8'd32, 8'd48, 8'd64, 8'd96, 8'd128};
    set_stream(FRAME_ZERO + FRAME_PERIOD + 64'd500);
    time_valid = 1'b1;
    outcome_ready = 1'b0;
    rate_ready = 1'b0;
    u_memory.ring_base = desc_base;
    u_memory.ring_bytes = 32 << desc_size_log2;
    apply_reset();

    case (test_name)
      "checks": test_checks();
      "random": test_random(count);
      "far": test_far();
      "rate": test_rate();
      "rate_many": test_rate_many();
      "wrap": test_wrap();
      "contexts": test_contexts();
      "contexts_closing": test_contexts_closing();
      "read_error": test_read_error();
      "disable": test_disable();
      "reenable": test_reenable();
      "code": test_code(count);
      "capacity": test_capacity();
      "reset": test_reset();
      "throughput": test_throughput();
      default: fail({"unknown test ", test_name});
    endcase

    // Check that every context came back and the engine is idle
    while (closing_count() != 0) @(negedge clk);
    repeat (50) @(negedge clk);
    if (test_name != "read_error") begin
      if (held.size() != 0) fail("contexts still held at the end");
      if (!idle) begin
        $display("bursts %0d releases %0d fetch %0d check %0d decide %0d free %0d", bursts_seen,
                 releases_done, u_dut.fetch_idle, u_dut.check_idle, u_dut.decide_idle,
                 u_dut.free_contexts);
        fail("engine not idle at the end");
      end
    end
    $display(
        "results %0d: accepted %0d invalid %0d late %0d overlap %0d over capacity %0d rate ack %0d",
        results_seen, status_count[0], status_count[int'(STATUS_INVALID)],
        status_count[int'(STATUS_LATE)], status_count[int'(STATUS_OVERLAP)],
        status_count[int'(STATUS_OVER_CAPACITY)], status_count[int'(STATUS_RATE_ACK)]);
    if (results_seen > 0) begin
      $display("throughput: %0d descriptors in %0d cycles from the first read", results_seen,
               last_result_cycle - first_fetch_cycle);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Handshake rules on the outputs
  a_outcome_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    outcome_valid && !outcome_ready |=> outcome_valid && $stable(
      outcome
  ));

  a_rate_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rate_valid && !rate_ready |=> rate_valid && $stable(
      rate
  ));

  a_burst_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) burst_valid |=> !burst_valid);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> $past(
      !arvalid && !outcome_valid && !rate_valid
  ));

endmodule
