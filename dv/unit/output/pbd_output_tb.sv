// Output unit testbench

module pbd_output_tb;
  import pbd_pkg::*;

  localparam int OUTCOME_SOURCES = 4;
  localparam int COLUMNS = 10;
  localparam int MAX_CASES = 256;
  localparam int MAX_BURSTS = 8192;
  localparam int PAYLOAD_BYTES_MAX = 240;
  localparam longint WATCHDOG_CYCLES = 1_000_000;
  localparam logic [63:0] REPORT_BASE = 64'h0000_0001_FFFF_FF80;
  localparam logic [63:0] SAMPLE_COUNT_START = 64'h0000_0000_FFFF_8000;

  typedef enum int {
    KIND_DECODE,
    KIND_EARLY
  } kind_e;

  // Clock, reset and time
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  time_t  sample_count;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  assign sample_count = SAMPLE_COUNT_START + 64'(cycle);

  // DUT ports
  logic enable;
  logic [4:0] report_size_log2;
  logic [31:0] report_producer;
  logic burst_valid;
  burst_t burst;
  logic [NUM_CONTEXTS-1:0] cleared = '0;
  logic outcome_valid[OUTCOME_SOURCES];
  logic outcome_ready[OUTCOME_SOURCES];
  outcome_t outcome[OUTCOME_SOURCES];
  logic coarse_valid;
  logic coarse_ready;
  coarse_metrics_t coarse;
  logic esn0_valid;
  logic esn0_ready;
  esn0_metrics_t esn0;
  logic hard_valid[NUM_ENGINES];
  logic hard_ready[NUM_ENGINES];
  hard_beat_t hard[NUM_ENGINES];
  logic result_valid[NUM_ENGINES];
  logic result_ready[NUM_ENGINES];
  engine_result_t result[NUM_ENGINES];
  logic paybuf_release_valid;
  paybuf_t paybuf_release;
  logic ctx_release_valid;
  ctx_t ctx_release;
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic tvalid;
  logic tready;
  logic [63:0] tdata;
  logic [7:0] tkeep;
  logic tlast;
  logic [CARRIER_W-1:0] tid;
  logic [PAYLOAD_TUSER_W-1:0] tuser;
  logic write_error;
  logic report_valid;
  status_e report_status;
  logic [31:0] report_latency;
  logic report_discarded;
  logic idle;

  pbd_output #(
      .OUTCOME_SOURCES(OUTCOME_SOURCES)
  ) dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_enable              (enable),
      .i_report_base         (REPORT_BASE),
      .i_report_size_log2    (report_size_log2),
      .o_report_producer     (report_producer),
      .i_sample_count        (sample_count),
      .i_burst_valid         (burst_valid),
      .i_burst               (burst),
      .i_cleared             (cleared),
      .i_outcome_valid       (outcome_valid),
      .o_outcome_ready       (outcome_ready),
      .i_outcome             (outcome),
      .i_coarse_valid        (coarse_valid),
      .o_coarse_ready        (coarse_ready),
      .i_coarse              (coarse),
      .i_esn0_valid          (esn0_valid),
      .o_esn0_ready          (esn0_ready),
      .i_esn0                (esn0),
      .i_hard_valid          (hard_valid),
      .o_hard_ready          (hard_ready),
      .i_hard                (hard),
      .i_result_valid        (result_valid),
      .o_result_ready        (result_ready),
      .i_result              (result),
      .o_paybuf_release_valid(paybuf_release_valid),
      .o_paybuf_release      (paybuf_release),
      .o_ctx_release_valid   (ctx_release_valid),
      .o_ctx_release         (ctx_release),
      .m_axi_awvalid         (awvalid),
      .m_axi_awready         (awready),
      .m_axi_awid            (awid),
      .m_axi_awaddr          (awaddr),
      .m_axi_awlen           (awlen),
      .m_axi_awsize          (awsize),
      .m_axi_awburst         (awburst),
      .m_axi_awlock          (awlock),
      .m_axi_awcache         (awcache),
      .m_axi_awprot          (awprot),
      .m_axi_awqos           (awqos),
      .m_axi_wvalid          (wvalid),
      .m_axi_wready          (wready),
      .m_axi_wdata           (wdata),
      .m_axi_wstrb           (wstrb),
      .m_axi_wlast           (wlast),
      .m_axi_bvalid          (bvalid),
      .m_axi_bready          (bready),
      .m_axi_bid             (bid),
      .m_axi_bresp           (bresp),
      .m_axis_payload_tvalid (tvalid),
      .m_axis_payload_tready (tready),
      .m_axis_payload_tdata  (tdata),
      .m_axis_payload_tkeep  (tkeep),
      .m_axis_payload_tlast  (tlast),
      .m_axis_payload_tid    (tid),
      .m_axis_payload_tuser  (tuser),
      .o_write_error         (write_error),
      .o_report_valid        (report_valid),
      .o_report_status       (report_status),
      .o_report_latency      (report_latency),
      .o_report_discarded    (report_discarded),
      .o_idle                (idle)
  );

  // Test settings
  string test_name;
  int epoch = 0;
  int errors = 0;
  int aw_ready_percent = 70;
  int w_ready_percent = 70;
  int b_delay_max = 20;
  int t_ready_percent = 80;
  int error_response_at = 0;
  int gap_max = 40;
  int decode_delay_max = 300;

  // CRC cases from the independent model
  int case_count;
  int case_payload_bits[MAX_CASES];
  int case_zc[MAX_CASES];
  int case_kprime[MAX_CASES];
  int case_crc_ok[MAX_CASES];
  logic [LANES-1:0] case_column[MAX_CASES][COLUMNS];
  logic [8*PAYLOAD_BYTES_MAX-1:0] case_payload[MAX_CASES];

  // Burst records
  int burst_count = 0;
  kind_e b_kind[MAX_BURSTS];
  int b_ctx[MAX_BURSTS];
  int b_carrier[MAX_BURSTS];
  int b_seq[MAX_BURSTS];
  int b_tag[MAX_BURSTS];
  logic [31:0] b_desc[MAX_BURSTS];
  int b_case[MAX_BURSTS];
  status_e b_early_status[MAX_BURSTS];
  int b_iterations[MAX_BURSTS];
  bit b_converged[MAX_BURSTS];
  bit b_has_coarse[MAX_BURSTS];
  bit b_cleared[MAX_BURSTS];
  int cleared_percent = 0;
  bit b_has_esn0[MAX_BURSTS];
  logic [31:0] b_frequency[MAX_BURSTS];
  logic [31:0] b_timing[MAX_BURSTS];
  logic [15:0] b_uw[MAX_BURSTS];
  logic [15:0] b_esn0[MAX_BURSTS];
  logic [31:0] b_sample_end[MAX_BURSTS];

  function automatic logic [31:0] b_end_time(input int id);
    return b_sample_end[id] - 32'd100;
  endfunction
  longint b_done_cycle[MAX_BURSTS];
  int b_paybuf[MAX_BURSTS];
  bit b_reported[MAX_BURSTS];
  bit b_report_ok[MAX_BURSTS];
  bit b_payload_seen[MAX_BURSTS];
  int burst_by_key[int];

  // Rejection records, in descriptor order
  int reject_count = 0;
  logic [31:0] r_desc[MAX_BURSTS];
  int r_carrier[MAX_BURSTS];
  int r_tag[MAX_BURSTS];
  status_e r_status[MAX_BURSTS];
  desc_type_e r_type[MAX_BURSTS];
  int reject_next_report = 0;

  // Ownership as the testbench sees it
  int ctx_free[$];
  int ctx_owner[NUM_CONTEXTS];
  int paybuf_free[$];
  int paybuf_owner[NUM_PAYLOAD_BUFFERS];
  int seq_next_assign[NUM_CARRIERS];
  int seq_next_report[NUM_CARRIERS];
  int payload_last_seq[NUM_CARRIERS];
  logic [31:0] desc_next = 32'h100;

  // Work queues of the drivers
  int engine_queue[NUM_ENGINES][$];
  outcome_t outcome_queue[OUTCOME_SOURCES][$];
  int outcome_burst[OUTCOME_SOURCES][$];
  int handed_over = 0;
  int to_hand_over = 0;

  // Counters
  int reports_checked = 0;
  int bursts_reported = 0;
  int payloads_checked = 0;
  int pass_expected = 0;
  int b_ok_count = 0;
  int b_response_count = 0;
  int report_valid_count = 0;
  int discard_count = 0;
  int write_error_pulses = 0;
  longint error_cycle = -1;
  int aw_after_error = 0;
  longint latency_max = 0;
  longint span_min = 1_000_000;
  longint span_total = 0;
  int span_count = 0;
  longint first_cycle;
  longint last_report_cycle;

  // Report an error and keep count
  function automatic void fail(input string message);
    $display("ERROR: %s (cycle %0d)", message, cycle);
    errors++;
  endfunction

  // Load the cases written by prepare
  task automatic load_cases();
    string path;
    int file;
    int count;
    if (!$value$plusargs("cases=%s", path)) path = "build/output/cases";
    path = {path, "/cases.txt"};
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("ERROR: cannot open %s, run dv/unit/output/prepare first", path);
      $fatal(1);
    end
    count = $fscanf(file, "%d\n", case_count);
    if (count != 1 || case_count > MAX_CASES || case_count < 1) begin
      $display("ERROR: bad case count in %s", path);
      $fatal(1);
    end
    for (int index = 0; index < case_count; index++) begin
      count = $fscanf(
          file,
          "%d %d %d %d\n",
          case_payload_bits[index],
          case_zc[index],
          case_kprime[index],
          case_crc_ok[index]
      );
      if (count != 4) begin
        $display("ERROR: case %0d header unreadable", index);
        $fatal(1);
      end
      for (int column = 0; column < COLUMNS; column++) begin
        count = $fscanf(file, "%h\n", case_column[index][column]);
        if (count != 1) begin
          $display("ERROR: case %0d column %0d unreadable", index, column);
          $fatal(1);
        end
      end
      count = $fscanf(file, "%h\n", case_payload[index]);
      if (count != 1) begin
        $display("ERROR: case %0d payload unreadable", index);
        $fatal(1);
      end
    end
    $fclose(file);
    $display("loaded %0d CRC24A cases from %s", case_count, path);
  endtask

  // Wait for a free context or payload buffer
  task automatic take_ctx(output int ctx);
    while (ctx_free.size() == 0) @(posedge clk);
    ctx = ctx_free.pop_front();
  endtask

  task automatic take_paybuf(output int buffer);
    while (paybuf_free.size() == 0) @(posedge clk);
    buffer = paybuf_free.pop_front();
  endtask

  // Broadcast a new burst and its metrics
  task automatic new_burst(input kind_e kind, input int carrier, input int case_index,
                           output int id);
    int ctx;
    burst_t item;
    coarse_metrics_t coarse_item;
    esn0_metrics_t esn0_item;
    take_ctx(ctx);
    id = burst_count++;
    b_kind[id] = kind;
    b_ctx[id] = ctx;
    ctx_owner[ctx] = id;
    b_carrier[id] = carrier;
    b_seq[id] = seq_next_assign[carrier]++;
    b_tag[id] = $urandom_range(0, 65535);
    b_desc[id] = desc_next++;
    b_case[id] = case_index;
    b_iterations[id] = $urandom_range(1, 10);
    b_converged[id] = ($urandom_range(0, 9) != 0);
    b_has_coarse[id] = ($urandom_range(0, 5) != 0);
    b_has_esn0[id] = (kind == KIND_DECODE) || ($urandom_range(0, 5) != 0);
    b_frequency[id] = $urandom;
    b_timing[id] = $urandom;
    b_uw[id] = 16'($urandom);
    b_esn0[id] = 16'($urandom);
    b_sample_end[id] = sample_count[31:0] + 32'($urandom_range(0, 4000)) - 32'd1000;
    b_reported[id] = 1'b0;
    b_report_ok[id] = 1'b0;
    b_payload_seen[id] = 1'b0;
    b_paybuf[id] = -1;
    b_done_cycle[id] = -1;
    burst_by_key[carrier*65536+b_seq[id]] = id;

    item = '0;
    item.ctx = ctx_t'(ctx);
    item.carrier = carrier_t'(carrier);
    item.seq_number = 16'(b_seq[id]);
    item.tag = 16'(b_tag[id]);
    item.desc_index = b_desc[id];
    item.sample_end = b_sample_end[id];
    item.end_time = b_end_time(id);
    if (kind == KIND_DECODE) begin
      item.code.payload_bits = KPRIME_W'(case_payload_bits[case_index]);
      item.code.kprime = KPRIME_W'(case_kprime[case_index]);
      item.code.zc = ZC_W'(case_zc[case_index]);
      if (case_crc_ok[case_index] != 0 && b_converged[id]) pass_expected++;
    end else begin
      item.code.payload_bits = KPRIME_W'($urandom_range(24, 1896));
      item.code.kprime = KPRIME_W'($urandom_range(48, 1920));
      item.code.zc = ZC_W'($urandom_range(2, 192));
    end
    burst_queue.push_back(item);
    cleared[ctx] = 1'b0;
    while (burst_queue.size() != 0 || burst_valid) @(posedge clk);

    // Mark some bursts as ended by a clear of the enable, as the pool does after the broadcast
    b_cleared[id] = $urandom_range(0, 99) < cleared_percent;
    cleared[ctx]  = b_cleared[id];

    if (b_has_coarse[id]) begin
      coarse_item.ctx = ctx_t'(ctx);
      coarse_item.frequency_offset = b_frequency[id];
      coarse_item.timing_offset = b_timing[id];
      coarse_item.uw_metric = b_uw[id];
      coarse_queue.push_back(coarse_item);
    end
    if (b_has_esn0[id]) begin
      esn0_item.ctx = ctx_t'(ctx);
      esn0_item.esn0_db = b_esn0[id];
      esn0_queue.push_back(esn0_item);
    end
    while (coarse_queue.size() != 0 || esn0_queue.size() != 0 || coarse_valid || esn0_valid) begin
      @(posedge clk);
    end
  endtask

  // Queue a decoded burst on an engine
  task automatic add_decode(input int carrier, input int case_index, input int engine);
    int id;
    int buffer;
    new_burst(KIND_DECODE, carrier, case_index, id);
    take_paybuf(buffer);
    b_paybuf[id] = buffer;
    paybuf_owner[buffer] = id;
    engine_queue[engine].push_back(id);
    to_hand_over++;
  endtask

  // Queue a burst that ended before decoding
  task automatic add_early(input int carrier, input int source, input status_e status);
    int id;
    outcome_t item;
    new_burst(KIND_EARLY, carrier, 0, id);
    b_early_status[id] = status;
    item = '0;
    item.ctx = ctx_t'(b_ctx[id]);
    item.has_ctx = 1'b1;
    item.status = status;
    item.desc_type = DESC_BURST;
    item.carrier = carrier_t'(carrier);
    item.tag = 16'(b_tag[id]);
    item.desc_index = b_desc[id];
    outcome_queue[source].push_back(item);
    outcome_burst[source].push_back(id);
    to_hand_over++;
  endtask

  // Queue a descriptor rejection or rate-change acknowledgement
  task automatic add_reject(input status_e status);
    int id;
    outcome_t item;
    id = reject_count++;
    r_desc[id] = desc_next++;
    r_carrier[id] = $urandom_range(0, NUM_CARRIERS - 1);
    r_tag[id] = $urandom_range(0, 65535);
    r_status[id] = status;
    r_type[id] = (status == STATUS_RATE_ACK) ? DESC_RATE_CHANGE : DESC_BURST;
    item = '0;
    item.has_ctx = 1'b0;
    item.status = status;
    item.desc_type = r_type[id];
    item.carrier = carrier_t'(r_carrier[id]);
    item.tag = 16'(r_tag[id]);
    item.desc_index = r_desc[id];
    outcome_queue[0].push_back(item);
    outcome_burst[0].push_back(-1);
    to_hand_over++;
  endtask

  // Engine model: decode time, ten columns, then the result
  task automatic engine_driver(input int engine);
    forever begin
      int id;
      int case_index;
      hard_beat_t beat;
      engine_result_t outcome_item;
      int job_epoch;
      while (engine_queue[engine].size() == 0) @(posedge clk);
      id = engine_queue[engine].pop_front();
      job_epoch = epoch;
      case_index = b_case[id];
      repeat ($urandom_range(0, decode_delay_max)) @(posedge clk);
      if (job_epoch != epoch) continue;
      for (int column = 0; column < COLUMNS; column++) begin
        beat.ctx = ctx_t'(b_ctx[id]);
        beat.payload_buffer = paybuf_t'(b_paybuf[id]);
        beat.column = 4'(column);
        beat.bits = case_column[case_index][column];
        beat.last = (column == COLUMNS - 1);
        hard_queue[engine].push_back(beat);
      end
      while (hard_queue[engine].size() != 0 || hard_valid[engine]) @(posedge clk);
      repeat ($urandom_range(0, 6)) @(posedge clk);
      if (job_epoch != epoch) continue;
      outcome_item.ctx = ctx_t'(b_ctx[id]);
      outcome_item.payload_buffer = paybuf_t'(b_paybuf[id]);
      outcome_item.iterations = ITER_W'(b_iterations[id]);
      outcome_item.converged = b_converged[id];
      result_queue[engine].push_back(outcome_item);
      result_burst[engine].push_back(id);
    end
  endtask

  // Channel drivers, one assignment of each valid per cycle
  burst_t burst_queue[$];
  coarse_metrics_t coarse_queue[$];
  esn0_metrics_t esn0_queue[$];
  hard_beat_t hard_queue[NUM_ENGINES][$];
  engine_result_t result_queue[NUM_ENGINES][$];
  int result_burst[NUM_ENGINES][$];
  int outcome_current[OUTCOME_SOURCES];

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_valid  <= 1'b0;
      coarse_valid <= 1'b0;
      esn0_valid   <= 1'b0;
    end else begin
      if (burst_queue.size() > 0) begin
        burst <= burst_queue.pop_front();
        burst_valid <= 1'b1;
      end else begin
        burst_valid <= 1'b0;
      end
      if (!coarse_valid || coarse_ready) begin
        if (coarse_queue.size() > 0) begin
          coarse <= coarse_queue.pop_front();
          coarse_valid <= 1'b1;
        end else begin
          coarse_valid <= 1'b0;
        end
      end
      if (!esn0_valid || esn0_ready) begin
        if (esn0_queue.size() > 0) begin
          esn0 <= esn0_queue.pop_front();
          esn0_valid <= 1'b1;
        end else begin
          esn0_valid <= 1'b0;
        end
      end
    end
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine_drive
    always @(posedge clk) begin
      if (!rst_n) begin
        hard_valid[engine]   <= 1'b0;
        result_valid[engine] <= 1'b0;
      end else begin
        if (!hard_valid[engine] || hard_ready[engine]) begin
          if (hard_queue[engine].size() > 0 && $urandom_range(0, 3) != 0) begin
            hard[engine] <= hard_queue[engine].pop_front();
            hard_valid[engine] <= 1'b1;
          end else begin
            hard_valid[engine] <= 1'b0;
          end
        end
        if (result_valid[engine] && result_ready[engine]) begin
          b_done_cycle[result_burst[engine].pop_front()] = cycle;
          handed_over++;
        end
        if (!result_valid[engine] || result_ready[engine]) begin
          if (result_queue[engine].size() > 0) begin
            result[engine] <= result_queue[engine].pop_front();
            result_valid[engine] <= 1'b1;
          end else begin
            result_valid[engine] <= 1'b0;
          end
        end
      end
    end
  end

  // Outcome sources with random pauses
  for (genvar source = 0; source < OUTCOME_SOURCES; source++) begin : g_outcome_drive
    always @(posedge clk) begin
      if (!rst_n) begin
        outcome_valid[source] <= 1'b0;
      end else begin
        if (outcome_valid[source] && outcome_ready[source]) begin
          if (outcome_current[source] >= 0) b_done_cycle[outcome_current[source]] = cycle;
          handed_over++;
        end
        if (!outcome_valid[source] || outcome_ready[source]) begin
          if (outcome_queue[source].size() > 0 && $urandom_range(0, 4) == 0) begin
            outcome[source] <= outcome_queue[source].pop_front();
            outcome_current[source] = outcome_burst[source].pop_front();
            outcome_valid[source] <= 1'b1;
          end else begin
            outcome_valid[source] <= 1'b0;
          end
        end
      end
    end
  end

  // Expected report bytes, latency excluded
  function automatic logic [255:0] expected_burst_report(input int id);
    logic [255:0] report;
    status_e status;
    int payload_bytes;
    bit detected;
    report = '0;
    if (b_kind[id] == KIND_DECODE) begin
      status = (case_crc_ok[b_case[id]] != 0 && b_converged[id]) ? STATUS_CRC_PASS :
          STATUS_CRC_FAIL;
      report[31:24] = 8'(b_iterations[id]);
    end else if (b_cleared[id]) begin
      status = STATUS_OVERRUN;
    end else begin
      status = b_early_status[id];
    end
    payload_bytes = (status == STATUS_CRC_PASS) ? (case_payload_bits[b_case[id]] + 7) / 8 : 0;
    report[7:0] = 8'(DESC_BURST);
    report[15:8] = 8'(status);
    report[23:16] = 8'(b_carrier[id]);
    report[47:32] = 16'(b_tag[id]);
    report[63:48] = 16'(b_seq[id]);
    report[95:64] = b_desc[id];
    detected = b_kind[id] == KIND_DECODE ||
        (b_early_status[id] == STATUS_OVERRUN && b_has_coarse[id] && !b_cleared[id]);
    if (detected && b_has_esn0[id]) report[111:96] = b_esn0[id];
    if (detected && b_has_coarse[id]) begin
      report[127:112] = b_uw[id];
      report[159:128] = b_frequency[id];
      report[191:160] = b_timing[id];
    end
    report[239:224] = 16'(payload_bytes);
    return report;
  endfunction

  function automatic logic [255:0] expected_reject_report(input int id);
    logic [255:0] report;
    report = '0;
    report[7:0] = 8'(r_type[id]);
    report[15:8] = 8'(r_status[id]);
    report[23:16] = 8'(r_carrier[id]);
    report[47:32] = 16'(r_tag[id]);
    report[95:64] = r_desc[id];
    return report;
  endfunction

  // Check one report against the records
  task automatic check_report(input logic [255:0] data, input longint write_cycle);
    logic [255:0] expected;
    logic [255:0] latency_mask;
    int carrier;
    int seq;
    int id;
    status_e status;
    longint low;
    longint high;
    longint latency;
    reports_checked++;
    checked_burst = -1;
    last_report_cycle = write_cycle;
    status = status_e'(data[11:8]);
    latency_mask = '0;
    latency_mask[223:192] = '1;
    if (status >= STATUS_INVALID) begin
      if (reject_next_report >= reject_count) begin
        fail("rejection report with none expected");
        return;
      end
      expected = expected_reject_report(reject_next_report);
      if (data !== expected) begin
        fail($sformatf("rejection %0d report %h, expected %h", reject_next_report, data, expected));
      end
      reject_next_report++;
      return;
    end
    checked_burst = -1;
    carrier = int'(data[23:16]);
    seq = int'(data[63:48]);
    if (carrier >= NUM_CARRIERS || !burst_by_key.exists(carrier * 65536 + seq)) begin
      fail($sformatf("report for unknown burst carrier %0d seq %0d", carrier, seq));
      return;
    end
    id = burst_by_key[carrier*65536+seq];
    checked_burst = id;
    if (seq != seq_next_report[carrier]) begin
      fail($sformatf(
           "carrier %0d report seq %0d, expected %0d", carrier, seq, seq_next_report[carrier]));
    end
    seq_next_report[carrier] = seq + 1;
    if (b_reported[id]) fail($sformatf("burst %0d reported twice", id));
    b_reported[id] = 1'b1;
    bursts_reported++;
    expected = expected_burst_report(id);
    if ((data & ~latency_mask) !== expected) begin
      fail($sformatf("burst %0d report %h, expected %h", id, data & ~latency_mask, expected));
    end

    // Latency from the end time lies between the verdict hand-over and the write
    low  = longint'($signed(SAMPLE_COUNT_START[31:0] + 32'(b_done_cycle[id]) - b_end_time(id)));
    high = longint'($signed(SAMPLE_COUNT_START[31:0] + 32'(write_cycle) - b_end_time(id)));
    if (low < 0) low = 0;
    if (high < 0) high = 0;
    latency = longint'(data[223:192]);
    if (b_kind[id] == KIND_EARLY &&
        !(b_early_status[id] == STATUS_OVERRUN && b_has_coarse[id] && !b_cleared[id])) begin
      // Bursts that were never detected report no latency
      low  = 0;
      high = 0;
    end
    if (b_done_cycle[id] < 0 || latency < low || latency > high) begin
      fail($sformatf("burst %0d latency %0d outside %0d..%0d", id, latency, low, high));
    end
    if (latency > latency_max) latency_max = latency;
    if (b_kind[id] == KIND_DECODE) begin
      longint span;
      span = write_cycle - b_done_cycle[id];
      if (span < span_min) span_min = span;
      span_total += span;
      span_count++;
    end
  endtask

  // Cycle in which the current address was first offered
  longint aw_start_cycle = 0;
  bit aw_offered = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || (awvalid && awready)) begin
      aw_offered <= 1'b0;
    end else if (awvalid && !aw_offered) begin
      aw_offered <= 1'b1;
      aw_start_cycle <= cycle;
    end
  end

  // Memory model for the report ring
  logic [255:0] captured_report[$];
  longint aw_cycle_queue[$];
  logic [63:0] aw_address_queue[$];
  int aw_count = 0;
  int w_beats = 0;
  logic [127:0] w_first;
  int b_pending_delay[$];
  logic [255:0] b_pending_data[$];
  int b_pending_bursts[$];
  int b_response_index = 0;
  int b_burst_queue[$];
  int checked_burst;
  longint b_wait = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // Take an address
      if (awvalid && awready) begin
        logic [63:0] expected;
        expected = REPORT_BASE + 64'((aw_count % (1 << report_size_log2)) * 32);
        if (awaddr !== expected) fail($sformatf("awaddr %h, expected %h", awaddr, expected));
        if (awlen !== 8'd1 || awsize !== 3'd4 || awburst !== 2'b01) begin
          fail("report write is not two 16-byte incrementing beats");
        end
        if (error_cycle >= 0 && (aw_offered ? aw_start_cycle : cycle) > error_cycle + 2) begin
          aw_after_error++;
        end
        aw_cycle_queue.push_back(cycle);
        aw_address_queue.push_back(awaddr);
        aw_count++;
      end

      // Take data beats
      if (wvalid && wready) begin
        if (wstrb !== '1) fail("partial write strobe");
        if (w_beats == 0) begin
          if (wlast) fail("wlast on the first beat");
          w_first = wdata;
          w_beats = 1;
        end else begin
          if (!wlast) fail("no wlast on the second beat");
          b_pending_data.push_back({wdata, w_first});
          captured_report.push_back({wdata, w_first});
          b_pending_delay.push_back($urandom_range(0, b_delay_max));
          w_beats = 0;
        end
      end

      // Answer in order once address and data are in
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        b_response_count++;
        begin
          int id;
          id = b_burst_queue.pop_front();
          if (id >= 0 && bresp == 2'b00 && error_cycle < 0) b_report_ok[id] = 1'b1;
        end
        if (bresp == 2'b00 && error_cycle < 0) b_ok_count++;
        if (bresp != 2'b00 && error_cycle < 0) error_cycle = cycle;
        b_wait = 0;
      end else if (!bvalid && b_pending_data.size() > 0 && aw_cycle_queue.size() > 0) begin
        if (b_wait >= b_pending_delay[0]) begin
          logic [255:0] data;
          longint write_cycle;
          data = b_pending_data.pop_front();
          void'(b_pending_delay.pop_front());
          write_cycle = aw_cycle_queue.pop_front();
          void'(aw_address_queue.pop_front());
          check_report(data, write_cycle);
          b_burst_queue.push_back(checked_burst);
          b_response_index++;
          bvalid <= 1'b1;
          bresp <= (b_response_index == error_response_at) ? 2'b10 : 2'b00;
          bid <= '0;
        end else begin
          b_wait++;
        end
      end

      awready <= ($urandom_range(0, 99) < aw_ready_percent);
      wready  <= ($urandom_range(0, 99) < w_ready_percent);
    end
  end

  // Payload stream sink
  logic [7:0] packet_bytes[$];
  int packet_carrier;
  int packet_user;

  always @(posedge clk) begin
    if (!rst_n) begin
      tready <= 1'b0;
    end else begin
      if (tvalid && tready) begin
        int valid_bytes;
        valid_bytes = 0;
        for (int lane = 0; lane < 8; lane++) begin
          if (tkeep[lane]) begin
            if (lane != valid_bytes) fail("tkeep is not contiguous from bit 0");
            valid_bytes++;
            packet_bytes.push_back(tdata[8*lane+:8]);
          end
        end
        if (!tlast && tkeep !== 8'hFF) fail("partial beat before tlast");
        if (packet_bytes.size() == valid_bytes) begin
          packet_carrier = int'(tid);
          packet_user = int'(tuser);
        end else if (int'(tid) != packet_carrier || int'(tuser) != packet_user) begin
          fail("tid or tuser changed inside a packet");
        end
        if (tlast) begin
          check_packet();
          packet_bytes.delete();
        end
      end
      tready <= ($urandom_range(0, 99) < t_ready_percent);
    end
  end

  task automatic check_packet();
    int carrier;
    int seq;
    int id;
    int case_index;
    int length;
    carrier = packet_carrier;
    seq = packet_user >> 16;
    if (!burst_by_key.exists(carrier * 65536 + seq)) begin
      fail($sformatf("payload for unknown burst carrier %0d seq %0d", carrier, seq));
      return;
    end
    id = burst_by_key[carrier*65536+seq];
    case_index = b_case[id];
    if (b_kind[id] != KIND_DECODE || case_crc_ok[case_index] == 0 || !b_converged[id]) begin
      fail($sformatf("payload for burst %0d, which has no passing CRC", id));
    end
    if ((packet_user & 16'hFFFF) != b_tag[id]) fail($sformatf("burst %0d payload tag", id));
    if (b_payload_seen[id]) fail($sformatf("burst %0d payload twice", id));
    if (seq <= payload_last_seq[carrier]) begin
      fail($sformatf(
           "carrier %0d payload seq %0d after %0d", carrier, seq, payload_last_seq[carrier]));
    end
    payload_last_seq[carrier] = seq;
    b_payload_seen[id] = 1'b1;
    length = (case_payload_bits[case_index] + 7) / 8;
    if (packet_bytes.size() != length) begin
      fail($sformatf("burst %0d payload %0d bytes, expected %0d", id, packet_bytes.size(), length));
      return;
    end
    for (int index = 0; index < length; index++) begin
      if (packet_bytes[index] !== case_payload[case_index][8*index+:8]) begin
        fail($sformatf(
             "burst %0d payload byte %0d is %h, expected %h",
             id,
             index,
             packet_bytes[index],
             case_payload[case_index][8*index+:8]
             ));
        break;
      end
    end
    payloads_checked++;
  endtask

  // Watch releases, pulses and the producer index
  always @(posedge clk) begin
    if (rst_n) begin
      if (report_valid) report_valid_count++;
      if (report_discarded) discard_count++;
      if (write_error) write_error_pulses++;
      if (report_producer > 32'(b_ok_count)) begin
        fail($sformatf("producer %0d ahead of %0d write responses", report_producer, b_ok_count));
      end
      if (ctx_release_valid) begin
        int id;
        id = ctx_owner[ctx_release];
        if (id < 0) begin
          fail($sformatf("release of free context %0d", ctx_release));
        end else begin
          if (!b_report_ok[id] && !(error_cycle >= 0 && !enable)) begin
            fail($sformatf("context %0d released before its report was written", ctx_release));
          end
          ctx_owner[ctx_release] = -1;
          ctx_free.push_back(int'(ctx_release));
        end
      end
      if (paybuf_release_valid) begin
        int id;
        id = paybuf_owner[paybuf_release];
        if (id < 0) begin
          fail($sformatf("release of free payload buffer %0d", paybuf_release));
        end else begin
          if (b_done_cycle[id] < 0) fail("payload buffer released before its result");
          paybuf_owner[paybuf_release] = -1;
          paybuf_free.push_back(int'(paybuf_release));
        end
      end
    end
  end


  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Start from reset with idle inputs
  task automatic reset_all();
    rst_n  <= 1'b0;
    enable <= 1'b1;
    ctx_free.delete();
    for (int ctx = 0; ctx < NUM_CONTEXTS; ctx++) begin
      ctx_free.push_back(ctx);
      ctx_owner[ctx] = -1;
    end
    paybuf_free.delete();
    for (int buffer = 0; buffer < NUM_PAYLOAD_BUFFERS; buffer++) begin
      paybuf_free.push_back(buffer);
      paybuf_owner[buffer] = -1;
    end
    for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
      seq_next_assign[carrier]  = 0;
      seq_next_report[carrier]  = 0;
      payload_last_seq[carrier] = -1;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Random mix of decodes, early ends and rejections
  task automatic run_mix(input int items, input int decode_percent, input int reject_percent);
    for (int item = 0; item < items; item++) begin
      int pick;
      int carrier;
      pick = $urandom_range(0, 99);
      carrier = $urandom_range(0, NUM_CARRIERS - 1);
      if (pick < reject_percent) begin
        status_e status;
        case ($urandom_range(
            0, 3
        ))
          0: status = STATUS_INVALID;
          1: status = STATUS_LATE;
          2: status = STATUS_OVERLAP;
          default: status = STATUS_RATE_ACK;
        endcase
        add_reject(status);
      end else if (pick < reject_percent + decode_percent) begin
        add_decode(carrier, $urandom_range(0, case_count - 1), $urandom_range(0, NUM_ENGINES - 1));
      end else begin
        case ($urandom_range(
            0, 3
        ))
          0: add_early(carrier, 1, STATUS_OVER_CAPACITY);
          1: add_early(carrier, 1, STATUS_OVERRUN);
          2: add_early(carrier, 2, STATUS_NO_DETECT);
          default: add_early(carrier, 3, STATUS_OVERRUN);
        endcase
      end
      if ((item % 100) == 99) $display("issued %0d of %0d descriptors", item + 1, items);
      repeat ($urandom_range(0, gap_max)) @(posedge clk);
    end
  endtask

  // Wait until every descriptor is reported and the unit is idle
  task automatic wait_drained();
    longint start;
    start = cycle;
    while (!(handed_over == to_hand_over && reports_checked == burst_count + reject_count &&
             b_ok_count == reports_checked && idle && ctx_free.size() == NUM_CONTEXTS &&
             paybuf_free.size() == NUM_PAYLOAD_BUFFERS)) begin
      @(posedge clk);
      if (cycle - start > 400_000) begin
        fail($sformatf(
             {
               "drain timed out: handed %0d/%0d reports %0d/%0d ok %0d idle %0d ",
               "contexts free %0d buffers free %0d"
             },
             handed_over,
             to_hand_over,
             reports_checked,
             burst_count + reject_count,
             b_ok_count,
             idle,
             ctx_free.size(),
             paybuf_free.size()
             ));
        return;
      end
    end
    repeat (10) @(posedge clk);
  endtask

  // Final checks shared by the ordinary tests
  task automatic final_checks();
    int missing_payloads;
    missing_payloads = 0;
    for (int id = 0; id < burst_count; id++) begin
      if (!b_reported[id]) fail($sformatf("burst %0d never reported", id));
    end
    if (reject_next_report != reject_count) begin
      fail($sformatf("%0d of %0d rejections reported", reject_next_report, reject_count));
    end
    if (payloads_checked != pass_expected) begin
      fail($sformatf("%0d payloads, expected %0d", payloads_checked, pass_expected));
    end
    if (int'(report_producer) != reports_checked) begin
      fail($sformatf("producer %0d, reports %0d", report_producer, reports_checked));
    end
    if (report_valid_count != reports_checked) begin
      fail($sformatf("%0d report pulses for %0d reports", report_valid_count, reports_checked));
    end
    if (!idle) fail("unit not idle at the end");
  endtask


  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "crc";
    $display("output test %s", test_name);
    load_cases();
    report_size_log2 = 5'd4;
    bresp = 2'b00;
    bid = '0;
    tready = 1'b0;

    case (test_name)
      "crc": begin
        gap_max = 10;
      end
      "order": begin
        gap_max = 30;
        decode_delay_max = 600;
      end
      "cleared": begin
        gap_max = 30;
        decode_delay_max = 600;
        cleared_percent = 30;
      end
      "backpressure": begin
        t_ready_percent = 3;
        gap_max = 5;
        decode_delay_max = 50;
      end
      "axi_random": begin
        aw_ready_percent = 25;
        w_ready_percent = 25;
        b_delay_max = 120;
        report_size_log2 = 5'd2;
      end
      "write_error": begin
        error_response_at = 12;
      end
      "layout", "reset": begin
      end
      default: begin
        $display("ERROR: unknown test %s", test_name);
        $fatal(1);
      end
    endcase

    reset_all();
    first_cycle = cycle;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      fork
        automatic int index = engine;
        engine_driver(index);
      join_none
    end

    case (test_name)
      "crc": begin
        for (int index = 0; index < case_count; index++) begin
          add_decode(index % NUM_CARRIERS, index, index % NUM_ENGINES);
          repeat ($urandom_range(0, gap_max)) @(posedge clk);
        end
        wait_drained();
        final_checks();
      end
      "order", "axi_random", "cleared": begin
        run_mix(600, 50, 15);
        wait_drained();
        final_checks();
      end
      "backpressure": begin
        run_mix(300, 80, 5);
        wait_drained();
        final_checks();
      end
      "layout": begin
        run_layout_directed();
      end
      "write_error": begin
        run_write_error();
      end
      "reset": begin
        run_reset();
      end
      default: ;
    endcase

    $display("descriptors %0d (bursts %0d, rejections %0d), payloads %0d, cycles %0d",
             burst_count + reject_count, burst_count, reject_count, payloads_checked,
             last_report_cycle - first_cycle);
    $display("largest report latency %0d cycles", latency_max);
    if (span_count > 0) begin
      $display("engine result to report address: shortest %0d cycles, mean %0d cycles", span_min,
               span_total / span_count);
    end
    if (errors != 0) begin
      $display("ERROR: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Directed layout check against hand-written bytes


  task automatic run_layout_directed();
    int id;
    int buffer;
    int case_index;
    logic [7:0] expected[32];
    logic [255:0] data;
    int payload_bytes;
    case_index = -1;
    for (int index = 0; index < case_count; index++) begin
      if (case_crc_ok[index] != 0 && case_index < 0) case_index = index;
    end
    desc_next = 32'h1234_5678;
    new_burst(KIND_DECODE, 5, case_index, id);
    $display("layout burst: ctx %0d, A = %0d bits", b_ctx[id], case_payload_bits[case_index]);

    // Overwrite the random metrics with fixed ones
    begin
      coarse_metrics_t coarse_item;
      esn0_metrics_t   esn0_item;
      coarse_item.ctx = ctx_t'(b_ctx[id]);
      coarse_item.frequency_offset = 32'hFFFF_F000;
      coarse_item.timing_offset = 32'h0000_0123;
      coarse_item.uw_metric = 16'h0A00;
      coarse_queue.push_back(coarse_item);
      esn0_item.ctx = ctx_t'(b_ctx[id]);
      esn0_item.esn0_db = 16'hFF80;
      esn0_queue.push_back(esn0_item);
      repeat (4) @(posedge clk);
    end
    b_has_coarse[id] = 1'b1;
    b_has_esn0[id] = 1'b1;
    b_frequency[id] = 32'hFFFF_F000;
    b_timing[id] = 32'h0000_0123;
    b_uw[id] = 16'h0A00;
    b_esn0[id] = 16'hFF80;
    b_iterations[id] = 7;
    b_converged[id] = 1'b1;
    pass_expected = 1;
    take_paybuf(buffer);
    b_paybuf[id] = buffer;
    paybuf_owner[buffer] = id;
    engine_queue[0].push_back(id);
    to_hand_over++;
    desc_next = 32'h0000_0009;
    add_reject(STATUS_RATE_ACK);
    wait_drained();
    final_checks();

    if (captured_report.size() != 2) begin
      fail($sformatf("%0d reports written, expected 2", captured_report.size()));
      return;
    end
    payload_bytes = (case_payload_bits[case_index] + 7) / 8;
    for (int report = 0; report < 2; report++) begin
      int tag;
      data = captured_report[report];
      if (data[7:0] == 8'h01) begin
        tag = b_tag[id];
        expected = '{
            8'h01,
            8'h00,
            8'h05,
            8'h07,
            8'(tag),
            8'(tag >> 8),
            8'h00,
            8'h00,
            8'h78,
            8'h56,
            8'h34,
            8'h12,
            8'h80,
            8'hFF,
            8'h00,
            8'h0A,
            8'h00,
            8'hF0,
            8'hFF,
            8'hFF,
            8'h23,
            8'h01,
            8'h00,
            8'h00,
            data[199:192],
            data[207:200],
            data[215:208],
            data[223:216],
            8'(payload_bytes),
            8'(payload_bytes >> 8),
            8'h00,
            8'h00
        };
      end else begin
        tag = r_tag[0];
        expected = '{
            8'h02,
            8'h08,
            8'(r_carrier[0]),
            8'h00,
            8'(tag),
            8'(tag >> 8),
            8'h00,
            8'h00,
            8'h09,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00,
            8'h00
        };
      end
      for (int index = 0; index < 32; index++) begin
        if (data[8*index+:8] !== expected[index]) begin
          fail($sformatf(
               "report %0d byte %0d is %h, expected %h",
               report,
               index,
               data[8*index+:8],
               expected[index]
               ));
        end
      end
    end
    $display("layout: reports %h and %h", captured_report[0], captured_report[1]);
  endtask

  // Write error, held contexts, then disable to idle
  task automatic run_write_error();
    int total;
    int ok_at_error;
    longint start;
    bit generator_done;
    generator_done = 1'b0;

    // Keep issuing while report writing halts, the generator blocks when resources run out
    fork
      begin
        run_mix(40, 60, 15);
        generator_done = 1'b1;
      end
    join_none

    start = cycle;
    while (error_cycle < 0 && cycle - start < 200_000) @(posedge clk);
    if (error_cycle < 0) begin
      fail("the error response was never given");
      return;
    end
    $display("write error response at cycle %0d after %0d good responses", error_cycle, b_ok_count);
    ok_at_error = b_ok_count;
    repeat (5000) @(posedge clk);
    if (write_error_pulses != 1) fail($sformatf("%0d write error pulses", write_error_pulses));
    if (int'(report_producer) != ok_at_error) begin
      fail($sformatf("producer %0d after error, expected %0d", report_producer, ok_at_error));
    end
    if (aw_after_error != 0) fail($sformatf("%0d writes issued after the error", aw_after_error));
    if (idle) fail("idle while reports are held after a write error");
    $display("halted: %0d descriptors issued, %0d published, %0d contexts free",
             burst_count + reject_count, report_producer, ctx_free.size());

    // Clear enable and expect every remaining report to be discarded
    enable <= 1'b0;
    start = cycle;
    while (!(generator_done && handed_over == to_hand_over && idle &&
             ctx_free.size() == NUM_CONTEXTS) && cycle - start < 300_000) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    total = burst_count + reject_count;
    if (!generator_done) fail("generator still blocked after enable was cleared");
    if (!idle) fail("not idle after enable was cleared");
    if (ctx_free.size() != NUM_CONTEXTS) fail("contexts still held after the discard");
    if (paybuf_free.size() != NUM_PAYLOAD_BUFFERS) fail("payload buffers still held");
    if (discard_count != total - ok_at_error) begin
      fail($sformatf("%0d reports discarded, expected %0d", discard_count, total - ok_at_error));
    end
    if (payloads_checked != pass_expected) begin
      fail($sformatf("%0d payloads, expected %0d", payloads_checked, pass_expected));
    end
    if (int'(report_producer) != ok_at_error) fail("producer moved during the discard");
    if (aw_after_error != 0) fail($sformatf("%0d writes issued after the error", aw_after_error));
    $display("discarded %0d of %0d reports, idle %0d cycles after enable was cleared",
             discard_count, total, cycle - start);
    last_report_cycle = cycle;
  endtask

  // Forget everything the testbench expects, as after a reset of the links
  task automatic clear_records();
    epoch++;
    burst_count = 0;
    reject_count = 0;
    reject_next_report = 0;
    burst_by_key.delete();
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      engine_queue[engine].delete();
      hard_queue[engine].delete();
      result_queue[engine].delete();
      result_burst[engine].delete();
    end
    for (int source = 0; source < OUTCOME_SOURCES; source++) begin
      outcome_queue[source].delete();
      outcome_burst[source].delete();
    end
    burst_queue.delete();
    coarse_queue.delete();
    esn0_queue.delete();
    cleared = '0;
    handed_over = 0;
    to_hand_over = 0;
    reports_checked = 0;
    bursts_reported = 0;
    payloads_checked = 0;
    pass_expected = 0;
    b_ok_count = 0;
    b_response_count = 0;
    report_valid_count = 0;
    discard_count = 0;
    write_error_pulses = 0;
    error_cycle = -1;
    aw_after_error = 0;
    aw_cycle_queue.delete();
    aw_address_queue.delete();
    aw_count = 0;
    w_beats  = 0;
    b_pending_delay.delete();
    b_pending_data.delete();
    b_burst_queue.delete();
    b_response_index = 0;
    b_wait = 0;
    captured_report.delete();
    packet_bytes.delete();
    desc_next = 32'h100;
  endtask

  // Reset in mid-traffic, then a fresh run that must be exact
  task automatic run_reset();
    longint start;
    fork
      begin : traffic
        run_mix(400, 60, 15);
      end
    join_none
    start = cycle;
    while (reports_checked < 60 && cycle - start < 100_000) @(posedge clk);
    $display("reset with %0d of %0d descriptors reported, %0d handed over", reports_checked,
             burst_count + reject_count, handed_over);
    disable traffic;
    rst_n <= 1'b0;
    @(posedge clk);
    repeat (4) begin
      @(posedge clk);
      if (awvalid || wvalid || tvalid) fail("a valid output is high in reset");
      // The hard decision and outcome inputs enter FIFOs, whose ready is their not-full state
      // and is high once the reset has emptied them. Nothing sends to them in reset.
      if (result_ready[0] || result_ready[1] || coarse_ready || esn0_ready) begin
        fail("a registered input ready is high in reset");
      end
    end
    clear_records();
    reset_all();
    if (report_producer !== '0) fail("producer index not cleared by reset");

    // Offer work in the first cycle after reset
    add_reject(STATUS_LATE);
    run_mix(200, 60, 15);
    wait_drained();
    final_checks();
  endtask

  // Released contexts must have been reported or discarded
  final begin
    if (errors == 0 && test_name == "") $display("ERROR: no test ran");
  end

endmodule
