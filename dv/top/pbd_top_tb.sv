// Top-level testbench

`timescale 1ns / 1ps

`ifndef PBD_TB_DUT
`define PBD_TB_DUT pbd_top
`endif

module pbd_top_tb;
  import pbd_tb_pkg::*;
  import pbd_tb_debug_pkg::*;

  localparam word_t POISON_WORD = {4{32'ha5a5_a5a5}};
  localparam int DRAIN_CYCLES = 3000;

  logic clk;
  logic rst_n;
  logic reset_cycle;
  logic reset_cycle_last;
  logic [63:0] sample_count;
  logic frame_pulse;
  logic debug_event_in;
  logic debug_event_out;
  logic irq;
  u64_t cycle;

  pbd_tb_apb_if apb_if (
      .clk(clk),
      .rst_n(rst_n),
      .reset_cycle(reset_cycle)
  );
  pbd_tb_axi_if axi_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pbd_tb_sample_if sample_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pbd_tb_payload_if payload_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  pbd_tb_debug_if debug_if (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .sample_count(sample_count)
  );
  assign debug_event_in = debug_if.event_in;
  assign debug_if.event_out = debug_event_out;


  `PBD_TB_DUT dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .s_axis_sample_tvalid(sample_if.tvalid),
      .s_axis_sample_tready(sample_if.tready),
      .s_axis_sample_tdata(sample_if.tdata),
      .s_axis_sample_tid(sample_if.tid),
      .s_axis_sample_tuser(sample_if.tuser),
      .i_sample_count(sample_count),
      .i_frame_pulse(frame_pulse),
      .m_axi_awvalid(axi_if.awvalid),
      .m_axi_awready(axi_if.awready),
      .m_axi_awid(axi_if.awid),
      .m_axi_awaddr(axi_if.awaddr),
      .m_axi_awlen(axi_if.awlen),
      .m_axi_awsize(axi_if.awsize),
      .m_axi_awburst(axi_if.awburst),
      .m_axi_awlock(),
      .m_axi_awcache(),
      .m_axi_awprot(),
      .m_axi_awqos(),
      .m_axi_wvalid(axi_if.wvalid),
      .m_axi_wready(axi_if.wready),
      .m_axi_wdata(axi_if.wdata),
      .m_axi_wstrb(axi_if.wstrb),
      .m_axi_wlast(axi_if.wlast),
      .m_axi_bvalid(axi_if.bvalid),
      .m_axi_bready(axi_if.bready),
      .m_axi_bid(axi_if.bid),
      .m_axi_bresp(axi_if.bresp),
      .m_axi_arvalid(axi_if.arvalid),
      .m_axi_arready(axi_if.arready),
      .m_axi_arid(axi_if.arid),
      .m_axi_araddr(axi_if.araddr),
      .m_axi_arlen(axi_if.arlen),
      .m_axi_arsize(axi_if.arsize),
      .m_axi_arburst(axi_if.arburst),
      .m_axi_arlock(),
      .m_axi_arcache(),
      .m_axi_arprot(),
      .m_axi_arqos(),
      .m_axi_rvalid(axi_if.rvalid),
      .m_axi_rready(axi_if.rready),
      .m_axi_rid(axi_if.rid),
      .m_axi_rdata(axi_if.rdata),
      .m_axi_rresp(axi_if.rresp),
      .m_axi_rlast(axi_if.rlast),
      .m_axis_payload_tvalid(payload_if.tvalid),
      .m_axis_payload_tready(payload_if.tready),
      .m_axis_payload_tdata(payload_if.tdata),
      .m_axis_payload_tkeep(payload_if.tkeep),
      .m_axis_payload_tlast(payload_if.tlast),
      .m_axis_payload_tid(payload_if.tid),
      .m_axis_payload_tuser(payload_if.tuser),
      .s_apb_psel(apb_if.psel),
      .s_apb_penable(apb_if.penable),
      .s_apb_pwrite(apb_if.pwrite),
      .s_apb_paddr(apb_if.paddr),
      .s_apb_pwdata(apb_if.pwdata),
      .s_apb_pstrb(apb_if.pstrb),
      .s_apb_pprot(apb_if.pprot),
      .s_apb_pready(apb_if.pready),
      .s_apb_prdata(apb_if.prdata),
      .s_apb_pslverr(apb_if.pslverr),
      .o_irq(irq),
      .i_debug_event(debug_event_in),
      .o_debug_event(debug_event_out)
  );

  KeyValues config_values;
  KeyValues registers;
  ApbDriver apb;
  AxiMemory memory;
  SampleDriver samples;
  PayloadSink sink;
  Scoreboard scoreboard;
  DebugProgram debug;
  string case_dir;
  int phase;
  bit stream_started;
  u64_t frame_reference;
  u64_t frame_period;
  u64_t pulse_extra;
  u64_t pulse_missing;
  u64_t report_consumer;
  int unsigned latency_field_carry;
  Scoreboard unstopped;
  bit [31:0] unstopped_statistics[string];

  // Register probes of the case
  typedef struct {
    string name;
    bit [15:0] address;
    int unsigned low;
    int unsigned high;
    int unsigned peak;
  } peak_probe_t;
  peak_probe_t peak_probes[$];
  peak_probe_t ones_probes[$];
  int ones_words[$];
  bit [31:0] ones_masks[$];
  u64_t window_keys[$];
  bit backlog_on;
  bit [15:0] backlog_address;
  int backlog_max;
  int backlog_peak;
  bit first_on;
  bit first_seen;
  string first_name;
  bit [15:0] first_when;
  int unsigned first_reaches;
  bit [15:0] first_then;
  int unsigned first_at_least;
  int probe_period;
  int probe_polls;

  // Registers that every poll within a window of ticks must read under a mask
  typedef struct {
    string name;
    bit [15:0] address;
    bit [31:0] mask;
    bit [31:0] value;
    u64_t from_tick;
    u64_t until_tick;
    int unsigned reads;
  } expect_probe_t;
  expect_probe_t expect_probes[$];
  u64_t probe_until;
  bit mismatch_on;
  bit [15:0] mismatch_status;
  bit [31:0] mismatch_status_mask;
  bit [15:0] mismatch_irq;
  bit [31:0] mismatch_irq_mask;
  int unsigned mismatch_expected;
  u64_t mismatch_first;
  int unsigned mismatch_events;
  u64_t disable_cycle;
  u64_t clear_accepted;

  // Note a read address or read data beat on the AXI port, sampled in the middle of the cycle
  logic read_address_seen;
  logic read_data_seen;
  always @(negedge clk) begin
    read_address_seen <= axi_if.arvalid;
    read_data_seen <= axi_if.rvalid;
  end

  // Mark the cycles after an edge at which i_rst_n was sampled low, and the cycle after that
  always @(posedge clk) begin
    reset_cycle <= !rst_n;
    reset_cycle_last <= reset_cycle;
  end

  // Hold the assertions off until the reset has reached the design
  pbd_tb_assert_hold #(.EDGES(2)) u_assert_hold (.i_clk(clk));

  // Generate clock
  initial begin
    clk = 1'b0;
    forever #0.833 clk = ~clk;
  end

  // Advance time, frame pulses and the link models once a cycle
  always @(posedge clk) begin
    longint offset;
    cycle <= cycle + 1;
    sample_count <= sample_count + 1;
    offset = longint'(sample_count + 1 - frame_reference);
    frame_pulse <= (frame_period != 0 && offset % longint'(frame_period) == 0 &&
                    sample_count + 1 != pulse_missing) ||
        (pulse_extra != 0 && sample_count + 1 == pulse_extra);
    if (memory != null) begin
      memory.cycle = cycle;
      memory.step(!rst_n);
      samples.step(cycle, sample_count, !rst_n);
      sink.step(cycle, !rst_n);
      if (!reset_cycle && stream_started && sample_if.tvalid && !sample_if.tready &&
          !debug_if.hold_allowed)
        fail($sformatf("sample tready low at cycle %0d outside reset", cycle));
    end
  end

  function automatic bit aborted(int own_phase);
    return phase != own_phase;
  endfunction

  function automatic string case_file(string name);
    return {case_dir, "/", name};
  endfunction

  // Write descriptors into their ring slots and publish them
  task automatic post_descriptors(u64_t base, int log2_size, int own_phase);
    int handle;
    string line;
    int index;
    u64_t post_tick;
    u64_t slot;
    word_t low;
    word_t high;
    bit [31:0] consumer;
    handle = $fopen(case_file("descriptors.txt"), "r");
    if (handle == 0) fail("cannot open descriptors.txt");
    forever begin
      if ($fgets(line, handle) <= 0 || aborted(own_phase)) break;
      if ($sscanf(line, "%d %h %h %h", index, post_tick, low, high) != 4)
        fail({"cannot parse descriptor ", line});
      while (sample_count < post_tick) @(posedge clk);

      // Wait for a free slot
      apb.read(16'(registers.get("DESC_CONSUMER")), consumer);
      if (aborted(own_phase)) break;
      while (index - int'(consumer) >= (1 << log2_size)) begin
        if (aborted(own_phase)) break;
        repeat (64) @(posedge clk);
        apb.read(16'(registers.get("DESC_CONSUMER")), consumer);
      end
      if (aborted(own_phase)) break;

      // Place and publish
      slot = base + u64_t'(index % (1 << log2_size)) * 32;
      if (index + 1 == int'(config_values.get("read_error_index"))) begin
        memory.error_base  = slot;
        memory.error_limit = slot + 32;
      end
      memory.poke(slot, low);
      memory.poke(slot + 16, high);
      apb.write(16'(registers.get("DESC_PRODUCER")), 32'(index + 1));
      $display("[%0d] descriptor %0d posted", cycle, index);
    end
    $fclose(handle);
  endtask

  // Poll the report ring, check each report, then free its slot
  task automatic collect_reports(u64_t base, int log2_size, int own_phase);
    bit [31:0] producer;
    u64_t slot;
    bit [255:0] raw;
    bit responded;
    forever begin
      repeat (100) @(posedge clk);
      if (aborted(own_phase)) break;
      apb.read(16'(registers.get("REPORT_PRODUCER")), producer);
      if (aborted(own_phase)) break;
      if (u64_t'(producer - 32'(report_consumer)) > (1 << log2_size))
        fail($sformatf("report producer %0d runs ahead of consumer %0d", producer, report_consumer
             ));
      while (32'(report_consumer) != producer) begin
        if (aborted(own_phase)) break;
        slot = base + u64_t'(report_consumer % (1 << log2_size)) * 32;
        raw  = {memory.peek(slot + 16), memory.peek(slot)};
        if (raw[127:0] == POISON_WORD || raw[255:128] == POISON_WORD)
          fail($sformatf("report %0d published before its data was written", report_consumer));
        responded = memory.response_cycle.exists(slot >> 4);
        responded &= memory.response_cycle.exists((slot + 16) >> 4);
        if (!responded)
          fail($sformatf("report %0d published before its write response", report_consumer));
        scoreboard.check_report(raw, memory.write_cycle[slot>>4], samples);

        // Poison the slot again and free it
        memory.poke(slot, POISON_WORD);
        memory.poke(slot + 16, POISON_WORD);
        memory.response_cycle.delete(slot >> 4);
        memory.response_cycle.delete((slot + 16) >> 4);
        report_consumer++;
        apb.write(16'(registers.get("REPORT_CONSUMER")), 32'(report_consumer));
      end
    end
  endtask

  // Check payload packets as they arrive
  task automatic collect_payloads(int own_phase);
    packet_t packet;
    forever begin
      if (aborted(own_phase)) break;
      if (sink.packets.try_get(packet)) scoreboard.check_packet(packet);
      else @(posedge clk);
    end
  endtask

  // Register the samples whose input cycles the latency checks need
  task automatic watch_samples();
    foreach (scoreboard.reports[index]) begin
      if (scoreboard.reports[index].measured) begin
        samples.watch(scoreboard.reports[index].carrier,
                      scoreboard.reports[index].last_symbol_tick);
      end
    end
  endtask

  // Read the probe file of the case and watch the window samples it names
  task automatic load_probes();
    int handle;
    string line;
    string kind;
    string name;
    int carrier;
    u64_t tick;
    int unsigned address;
    int unsigned low;
    int unsigned high;
    int unsigned other;
    bit [31:0] mask;
    bit [31:0] irq_mask;
    u64_t from_tick;
    u64_t until_tick;
    peak_probe_t peak;
    peak_probes.delete();
    ones_probes.delete();
    ones_words.delete();
    ones_masks.delete();
    window_keys.delete();
    backlog_on = 0;
    backlog_peak = 0;
    first_on = 0;
    first_seen = 0;
    probe_polls = 0;
    probe_period = 0;
    expect_probes.delete();
    probe_until = 0;
    mismatch_on = 0;
    mismatch_events = 0;
    if (config_values.get("probes") == 0) return;
    handle = $fopen(case_file("probe.txt"), "r");
    if (handle == 0) fail("cannot open probe.txt");
    while ($fgets(
        line, handle
    ) > 0) begin
      if (line.len() < 2) continue;
      void'($sscanf(line, "%s", kind));
      if (kind == "period" && $sscanf(line, "period %d", probe_period) == 1) continue;
      if (kind == "window" && $sscanf(line, "window %d %h", carrier, tick) == 2) begin
        window_keys.push_back(SampleDriver::key(carrier, tick));
        samples.watch(carrier, tick);
      end else if (kind == "peak" && $sscanf(
              line, "peak %h %d %d %s", address, low, high, name
          ) == 4) begin
        peak = '{name: name, address: 16'(address), low: low, high: high, peak: 0};
        peak_probes.push_back(peak);
      end else if (kind == "ones" && $sscanf(
              line, "ones %h %d %h %d %d %s", address, other, mask, low, high, name
          ) == 6) begin
        peak = '{name: name, address: 16'(address), low: low, high: high, peak: 0};
        ones_probes.push_back(peak);
        ones_words.push_back(int'(other));
        ones_masks.push_back(mask);
      end else if (kind == "backlog" && $sscanf(
              line, "backlog %h %d %s", address, low, name
          ) == 3) begin
        backlog_on = 1;
        backlog_address = 16'(address);
        backlog_max = int'(low);
      end else if (kind == "expect" && $sscanf(
              line, "expect %h %h %h %h %h %s", address, mask, other, from_tick, until_tick, name
          ) == 6) begin
        expect_probes.push_back('{name: name, address: 16'(address), mask: mask, value: other,
                                from_tick: from_tick, until_tick: until_tick, reads: 0});
        if (until_tick > probe_until) probe_until = until_tick;
      end else if (kind == "mismatch" && $sscanf(
              line,
              "mismatch %h %h %h %h %d %h %h %s",
              address,
              mask,
              other,
              irq_mask,
              low,
              from_tick,
              until_tick,
              name
          ) == 8) begin
        mismatch_on = 1;
        mismatch_status = 16'(address);
        mismatch_status_mask = mask;
        mismatch_irq = 16'(other);
        mismatch_irq_mask = irq_mask;
        mismatch_expected = low;
        mismatch_first = from_tick;
        if (until_tick > probe_until) probe_until = until_tick;
      end else if (kind == "first" && $sscanf(
              line, "first %h %d %h %d %s", address, low, other, high, name
          ) == 5) begin
        first_on = 1;
        first_when = 16'(address);
        first_reaches = low;
        first_then = 16'(other);
        first_at_least = high;
        first_name = name;
      end else fail({"cannot parse probe line ", line});
    end
    $fclose(handle);
    if (probe_period < 1) fail("probe.txt gives no poll period");
    $display(
        "[%0d] probes: %0d registers, %0d readouts, %0d windows, %0d expected reads, every %0d cycles",
        cycle, peak_probes.size(), ones_probes.size(), window_keys.size(), expect_probes.size(),
        probe_period);
  endtask

  // Poll the probe registers while traffic runs
  task automatic run_probes(int own_phase);
    bit [31:0] value;
    bit [31:0] other;
    int arrived;
    forever begin
      repeat (probe_period) @(posedge clk);
      if (aborted(own_phase)) break;
      probe_polls++;
      foreach (peak_probes[index]) begin
        apb.read(peak_probes[index].address, value);
        if (value > peak_probes[index].peak) begin
          peak_probes[index].peak = value;
          $display("[%0d] probe %s new peak %0d", cycle, peak_probes[index].name, value);
        end
      end

      // Count the set bits of a readout, such as the valid LLR buffers
      foreach (ones_probes[index]) begin
        int count;
        count = 0;
        for (int word = 0; word < ones_words[index]; word++) begin
          apb.read(ones_probes[index].address + 16'(4 * word), value);
          count += $countones(value & ones_masks[index]);
        end
        if (count > int'(ones_probes[index].peak)) begin
          ones_probes[index].peak = count;
          $display("[%0d] probe %s new peak %0d", cycle, ones_probes[index].name, count);
        end
      end

      // Count windows delivered against detector verdicts
      if (backlog_on) begin
        apb.read(backlog_address, value);
        arrived = 0;
        foreach (window_keys[index]) if (samples.accept_cycle.exists(window_keys[index])) arrived++;
        if (int'(value) > arrived)
          fail($sformatf("%0d detector verdicts after only %0d complete windows", value, arrived));
        if (arrived - int'(value) > backlog_peak) begin
          backlog_peak = arrived - int'(value);
          $display("[%0d] probe detector backlog %0d (%0d windows, %0d verdicts)", cycle,
                   backlog_peak, arrived, value);
        end
      end

      // Check the registers whose window holds this poll
      foreach (expect_probes[index]) begin
        if (sample_count < expect_probes[index].from_tick ||
            sample_count > expect_probes[index].until_tick)
          continue;
        apb.read(expect_probes[index].address, value);
        expect_probes[index].reads++;
        if ((value & expect_probes[index].mask) != expect_probes[index].value)
          fail($sformatf(
               "probe %s: register %h reads %h at reference + %0d ticks (cycle %0d%s), expected %h under mask %h",
               expect_probes[index].name,
               expect_probes[index].address,
               value,
               sample_count - frame_reference,
               cycle,
               disable_cycle != 0 ? $sformatf(
                   ", %0d after ENABLE was cleared", cycle - disable_cycle
               ) : "",
               expect_probes[index].value,
               expect_probes[index].mask
               ));
      end

      // Count frame-mismatch events, clearing the status and interrupt bits after each
      if (mismatch_on) check_mismatch();

      // Read the later count first, so it cannot include events after the trigger
      if (first_on && !first_seen) begin
        apb.read(first_then, other);
        apb.read(first_when, value);
        if (value >= first_reaches) begin
          first_seen = 1;
          $display("[%0d] probe %s: %0d counted when the trigger count reached %0d", cycle,
                   first_name, other, value);
          if (other < first_at_least)
            fail($sformatf(
                 "probe %s: %0d counted when the trigger count reached %0d, at least %0d expected",
                 first_name,
                 other,
                 value,
                 first_at_least
                 ));
        end
      end
    end
  endtask

  // Take one frame-mismatch event if the status bit is set, and clear it
  task automatic check_mismatch();
    bit [31:0] status;
    bit [31:0] interrupt;
    apb.read(mismatch_status, status);
    if ((status & mismatch_status_mask) == 0) return;
    apb.read(mismatch_irq, interrupt);
    mismatch_events++;
    $display(
        "[%0d] probe frame mismatch event %0d at reference + %0d ticks, IRQ_STATUS %h, o_irq %0d",
        cycle, mismatch_events, sample_count - frame_reference, interrupt, irq);
    if ((interrupt & mismatch_irq_mask) == 0 || !irq)
      fail($sformatf(
           "STATUS.FRAME_MISMATCH set by reference + %0d ticks without its interrupt: IRQ_STATUS %h, o_irq %0d",
           sample_count - frame_reference,
           interrupt,
           irq
           ));
    if (mismatch_events > mismatch_expected)
      fail($sformatf(
           "frame mismatch event %0d seen by reference + %0d ticks, the model expects %0d%s",
           mismatch_events,
           sample_count - frame_reference,
           mismatch_expected,
           mismatch_expected != 0 ? $sformatf(
               " (the pulse at reference + %0d)", mismatch_first - frame_reference
           ) : ""
           ));
    if (mismatch_events == 1 && sample_count < mismatch_first)
      fail($sformatf(
           "frame mismatch seen by reference + %0d ticks, before the pulse off the frame grid at reference + %0d",
           sample_count - frame_reference,
           mismatch_first - frame_reference
           ));
    apb.write(mismatch_status, mismatch_status_mask);
    apb.write(mismatch_irq, mismatch_irq_mask);
  endtask

  // Clear ENABLE at the case's tick, with the stream already held by the model
  task automatic disable_at(u64_t tick, int own_phase);
    while (sample_count < tick) begin
      if (aborted(own_phase)) return;
      @(posedge clk);
    end
    apb.write(16'(registers.get("CONTROL")), 32'h0);
    disable_cycle = cycle;
    $display("[%0d] ENABLE cleared at reference + %0d ticks, %0d samples sent", cycle,
             sample_count - frame_reference, samples.accepted);
  endtask

  // Check one polled peak against its bounds
  task automatic check_peak(peak_probe_t probe);
    $display("probe %s peak %0d over %0d polls (allowed %0d to %0d)", probe.name, probe.peak,
             probe_polls, probe.low, probe.high);
    if (probe.peak < probe.low || probe.peak > probe.high)
      fail($sformatf(
           "probe %s peak %0d outside %0d to %0d", probe.name, probe.peak, probe.low, probe.high));
  endtask

  // Check the polled values once the case is done
  task automatic check_probes();
    bit [31:0] value;
    if (config_values.get("probes") == 0) return;
    if (probe_polls == 0) fail("no probe poll ran");
    foreach (peak_probes[index]) check_peak(peak_probes[index]);
    foreach (ones_probes[index]) check_peak(ones_probes[index]);
    if (backlog_on) begin
      apb.read(backlog_address, value);
      $display("probe detector backlog peak %0d (allowed %0d), %0d verdicts for %0d windows",
               backlog_peak, backlog_max, value, window_keys.size());
      if (value != 32'(window_keys.size()))
        fail($sformatf("%0d detector verdicts for %0d windows", value, window_keys.size()));
      if (backlog_peak > backlog_max)
        fail($sformatf(
             "detector backlog reached %0d, at most %0d allowed", backlog_peak, backlog_max));
    end
    if (first_on && !first_seen)
      fail($sformatf("probe %s: trigger count never reached", first_name));
    foreach (expect_probes[index]) begin
      $display("probe %s: %0d reads from reference + %0d to %0d ticks", expect_probes[index].name,
               expect_probes[index].reads, expect_probes[index].from_tick - frame_reference,
               expect_probes[index].until_tick - frame_reference);
      if (expect_probes[index].reads == 0)
        fail($sformatf("probe %s: no read in its window", expect_probes[index].name));
    end
    if (mismatch_on) begin
      check_mismatch();
      $display("probe frame mismatch: %0d events, %0d expected", mismatch_events,
               mismatch_expected);
      if (mismatch_events != mismatch_expected)
        fail($sformatf(
             "%0d frame mismatch events, the model expects %0d", mismatch_events, mismatch_expected
             ));
    end
  endtask

  // Check that ENABLE was set again clear of both frame pulses around it, with the queue that the
  // model assumes still in the channelizer
  task automatic check_new_enable(u64_t program_start);
    u64_t margin;
    u64_t lag;
    u64_t low;
    u64_t high;
    margin = config_values.get("enable_margin");
    low = config_values.get("stream_lag_low");
    high = config_values.get("stream_lag_high");
    if (program_start + frame_period <= frame_reference + margin ||
        sample_count + margin >= frame_reference)
      fail($sformatf(
           "ENABLE set again from reference - %0d to reference - %0d, within %0d of a frame pulse",
           frame_reference - program_start,
           frame_reference - sample_count,
           margin
           ));
    lag = samples.lag(sample_count);
    $display("[%0d] ENABLE set again %0d ticks before the reference, channelizer %0d ticks behind",
             cycle, frame_reference - sample_count, lag);
    if (lag < low || lag > high)
      fail($sformatf("channelizer %0d ticks behind, the model assumes %0d to %0d", lag, low, high));
  endtask

  // Check the dropped samples of a stream carried over a clear of ENABLE. Every sample taken
  // after the clear is dropped except those that the new schedule enables, give or take the
  // samples around the clear that the ingest may still take or already drop.
  task automatic check_carried_stream(bit restarted);
    bit [31:0] dropped;
    longint expected;
    longint difference;
    longint tolerance;
    expected = longint'(samples.accepted - clear_accepted);
    expected += longint'(config_values.get("dropped_base"));
    expected -= longint'(config_values.get("enabled_samples"));
    tolerance = longint'(config_values.get("clear_boundary"));
    apb.read(16'(registers.get("SAMPLES_DROPPED")), dropped);
    difference = longint'(dropped) - expected;
    $display(
        "carried stream: %0d samples dropped, %0d expected within %0d, %0d cycles without a sample",
        dropped, expected, tolerance, samples.gap_cycles);
    if (difference > tolerance || difference < -tolerance)
      fail($sformatf("SAMPLES_DROPPED %0d, expected %0d within %0d", dropped, expected, tolerance));
    if (samples.gap_cycles != 0)
      fail($sformatf(
           "channelizer left %0d cycles without a sample, which ends the kept numbering",
           samples.gap_cycles
           ));

    // Require a cycle without a beat at the restart, because that alone drops the numbering
    if (restarted) begin
      $display("channelizer restart: %0d cycles without a sample", samples.restart_gap);
      if (samples.restart_gap == 0) fail("channelizer restarted without a cycle without a sample");
    end
  endtask

  // Run one case folder from configuration to the last report
  task automatic run_case();
    u64_t start;
    u64_t program_start;
    bit [31:0] status;
    int idle_wait;
    int own_phase;
    bit runs_on;
    bit carried;
    bit restarted;
    bit stream_ended;
    u64_t stream_until;
    config_values = new();
    config_values.load(case_file("config.txt"));
    registers = new();
    registers.load(case_file("regmap.txt"));
    scoreboard = new();
    scoreboard.load(case_file("expect.txt"));
    scoreboard.statistics = config_values.get("statistics") != 0;
    scoreboard.counter_start = sample_count - cycle;
    scoreboard.iterations_expected = int'(config_values.get("iterations_expected"));
    scoreboard.accuracy_limit = int'(config_values.get("esn0_accuracy"));
    scoreboard.latency_field_max = latency_field_carry;
    scoreboard.unstopped = unstopped;
    scoreboard.keeping = unstopped != null || config_values.get("replay") != 0;
    frame_reference = config_values.get("frame_reference");
    frame_period = config_values.get("frame_period");
    pulse_extra = config_values.get("pulse_extra");
    pulse_missing = config_values.get("pulse_missing");
    disable_cycle = 0;
    report_consumer = config_values.get("report_start");
    apb.set_timing(config_values);
    runs_on = config_values.get("stream_runs_on") != 0;
    carried = config_values.get("stream_carried") != 0;
    restarted = config_values.get("stream_restarted") != 0;
    stream_until = config_values.get("stream_until");
    if (!carried && !restarted) stream_started = 0;
    sink.packets = new();
    sink.restart(config_values);
    scoreboard.sink = sink;
    memory.read_hold_cycles = int'(config_values.get("read_hold_cycles"));
    memory.read_hold_address = config_values.get("read_hold_address");
    memory.write_hold_cycles = int'(config_values.get("write_hold_cycles"));
    memory.write_hold_index = int'(config_values.get("write_hold_index"));
    memory.read_low = config_values.get("desc_base");
    memory.read_high = memory.read_low + (u64_t'(32) << config_values.get("desc_log2"));
    memory.write_low = config_values.get("report_base");
    memory.write_high = memory.write_low + (u64_t'(32) << config_values.get("report_log2"));
    memory.error_base = 64'hffff_ffff_ffff_ffff;
    memory.error_limit = 0;
    if (config_values.get("write_error_index") != 0) begin
      memory.error_base = config_values.get("report_base") +
          ((config_values.get("write_error_index") - 1) % (1 << config_values.get("report_log2"))) *
          32;
      memory.error_limit = memory.error_base + 32;
    end
    for (u64_t slot = 0; slot < (1 << config_values.get("report_log2")); slot++) begin
      memory.poke(config_values.get("report_base") + (slot << 5), POISON_WORD);
      memory.poke(config_values.get("report_base") + (slot << 5) + 16, POISON_WORD);
    end
    debug.load(case_dir, apb, registers, scoreboard, memory, samples, sink, config_values.get(
               "report_base"), int'(config_values.get("report_log2")));
    debug.frame_reference = frame_reference;
    $display("[%0d] case %s: %0d descriptors, %0d reports, %0d payloads, %0d samples", cycle,
             case_dir, config_values.get("descriptors"), config_values.get("reports"),
             config_values.get("payloads"), config_values.get("samples"));

    // Configure and enable
    program_start = sample_count;
    apb.play(case_file("apb.txt"));
    $display("[%0d] registers programmed with %0d accesses", cycle, apb.accesses);
    if (sample_count >= frame_reference) fail("configuration ran past the first frame pulse");

    // Play the stream from its file, or keep playing the one carried over from the last part or
    // restarted since
    if (restarted && !samples.restarted) fail("ENABLE set again before the channelizer restart");
    if (carried || restarted) check_new_enable(program_start);
    else samples.open(case_file("samples.txt"), config_values.get("channel_delay"));
    watch_samples();
    load_probes();
    if (config_values.get("payload_hold_full") != 0) sink.hold(cycle, 0);
    if (config_values.get("payload_hold_enable") != 0)
      sink.hold(cycle, cycle + config_values.get("payload_hold_cycles"));
    stream_started = 1;

    // Run traffic until every report and payload is in
    start = cycle;
    own_phase = phase;
    fork
      post_descriptors(config_values.get("desc_base"), int'(config_values.get("desc_log2")),
                       own_phase);
      collect_reports(config_values.get("report_base"), int'(config_values.get("report_log2")),
                      own_phase);
      collect_payloads(own_phase);
      debug.run();
      if (probe_period > 0) run_probes(own_phase);
      if (config_values.get("payload_hold_full") != 0) release_when_full(own_phase);
      if (config_values.get("disable_tick") != 0)
        disable_at(config_values.get("disable_tick"), own_phase);
    join_none
    forever begin
      if (aborted(own_phase)) break;

      // A stream that runs on into the next part need only pass this part's end
      if (runs_on) stream_ended = samples.passed(stream_until) && (!debug.loaded || debug.finished);
      else stream_ended = samples.done();
      if (scoreboard.complete() && stream_ended && sample_count > probe_until) break;
      repeat (1000) @(posedge clk);
      if (cycle - start > config_values.get("watchdog"))
        fail($sformatf(
             "watchdog: %0d of %0d reports, %0d payloads, %0d samples sent",
             scoreboard.received_reports,
             scoreboard.reports.size(),
             scoreboard.received_payloads,
             samples.accepted
             ));
      if ((cycle - start) % 20000 < 1000)
        $display(
            "[%0d] progress: %0d samples, %0d reports, %0d payloads",
            cycle,
            samples.accepted,
            scoreboard.received_reports,
            scoreboard.received_payloads
        );
    end
    if (aborted(own_phase)) return;

    // Drain and check that nothing more arrives and the instance goes idle
    repeat (DRAIN_CYCLES) @(posedge clk);
    if (config_values.get("write_error_index") != 0) check_write_error();

    // Samples of enabled carriers keep IDLE low while the stream runs on
    idle_wait = 0;
    if (runs_on) $display("[%0d] STATUS.IDLE not awaited, the stream runs on", cycle);
    else
      do begin
        apb.read(16'(registers.get("STATUS")), status);
        idle_wait++;
        if (idle_wait > 100)
          fail($sformatf("STATUS.IDLE never set after the last report, STATUS %h", status));
        repeat (100) @(posedge clk);
      end while ((status & 32'(registers.get(
          "STATUS_IDLE"
      ))) == 0);
    phase++;
    repeat (200) @(posedge clk);
    if (sink.packets.num() != 0 || sink.open) fail("payload after the last expected one");

    // Check counters, error bits, the latency statistic and the interrupt
    apb.play(case_file("final.txt"));
    apb.read(16'(registers.get("MAX_LATENCY")), status);
    if (status != scoreboard.latency_field_max)
      fail($sformatf(
           "MAX_LATENCY %0d, largest report field %0d", status, scoreboard.latency_field_max));
    apb.read(16'(registers.get("IRQ_STATUS")), status);
    if (status != 32'(config_values.get("irq_expected")))
      fail($sformatf(
           "IRQ_STATUS %h at the end, expected %h", status, config_values.get("irq_expected")));
    if (irq != (status != 0)) fail($sformatf("o_irq %0d with IRQ_STATUS %h enabled", irq, status));
    apb.write(16'(registers.get("IRQ_STATUS")), status);
    repeat (3) @(posedge clk);
    if (irq) fail("o_irq still high after IRQ_STATUS was cleared");
    debug.final_check();
    check_probes();
    if (carried || restarted) check_carried_stream(restarted);
    $display("[%0d] final register checks done", cycle);
    scoreboard.summary();
    scoreboard.check_accuracy();
    if (scoreboard.statistics) begin
      $display("statistics: %0d missed, %0d false detections, %0d reports outside bounds",
               scoreboard.missed, scoreboard.false_detections, scoreboard.bound_misses);
      if (scoreboard.missed > int'(config_values.get("max_missed")))
        fail($sformatf(
             "%0d missed bursts, at most %0d allowed",
             scoreboard.missed,
             config_values.get(
                 "max_missed"
             )
             ));
      if (scoreboard.false_detections > int'(config_values.get("max_false")))
        fail($sformatf(
             "%0d false detections, at most %0d allowed",
             scoreboard.false_detections,
             config_values.get(
                 "max_false"
             )
             ));
    end
    $display("channelizer: %0d samples, max lag %0d cycles, %0d stall cycles", samples.accepted,
             samples.max_lag, samples.stall_cycles);
    $display("memory: %0d read bursts, %0d write bursts", memory.read_bursts, memory.write_bursts);
  endtask

  // Wait for the report write error, then disable and check what was discarded
  task automatic check_write_error();
    bit [31:0] status;
    bit [31:0] consumer;
    bit [31:0] producer;
    bit [31:0] discarded;
    int polls;
    polls = 0;
    do begin
      apb.read(16'(registers.get("STATUS")), status);
      polls++;
      if (polls > 200) fail("STATUS.REPORT_WRITE_ERROR never set");
      repeat (100) @(posedge clk);
    end while ((status & 32'(registers.get(
        "STATUS_REPORT_WRITE_ERROR_MASK"
    ))) == 0);
    apb.write(16'(registers.get("CONTROL")), 32'h0);
    polls = 0;
    do begin
      apb.read(16'(registers.get("STATUS")), status);
      polls++;
      if (polls > 2000)
        fail($sformatf("STATUS.IDLE never set after ENABLE was cleared, STATUS %h", status));
      repeat (100) @(posedge clk);
    end while ((status & 32'(registers.get(
        "STATUS_IDLE"
    ))) == 0);
    apb.read(16'(registers.get("REPORT_PRODUCER")), producer);
    apb.read(16'(registers.get("DESC_CONSUMER")), consumer);
    apb.read(16'(registers.get("REPORTS_DISCARDED")), discarded);
    $display("[%0d] write error: producer %0d, fetched %0d, discarded %0d", cycle, producer,
             consumer, discarded);
    if (producer != 32'(config_values.get("write_error_index") - 1))
      fail($sformatf("REPORT_PRODUCER %0d moved past the failed report", producer));
    if (discarded + producer + 1 < consumer || discarded + producer > consumer)
      fail($sformatf(
           "%0d reports discarded of %0d fetched and %0d published", discarded, consumer, producer
           ));
  endtask

  // Stop, hold, clear ENABLE while stopped and continue, before the wait for idle
  task automatic stop_over_disable();
    bit [31:0] value;
    u64_t started;
    u64_t cleared;
    u64_t boundary;
    int unsigned held;
    debug_if.hold_allowed = 1'b1;
    apb.write(16'(registers.get("DBG_CTRL")), 32'h1);
    started = cycle;
    forever begin
      apb.read(16'(registers.get("DBG_STATUS")), value);
      if (value[0]) break;
      if (cycle - started > config_values.get("stop_limit"))
        fail($sformatf(
             "STOPPED not reached %0d cycles after the stop, DBG_STATUS %h", cycle - started, value
             ));
      repeat (16) @(posedge clk);
    end
    apb.read(16'(registers.get("IRQ_STATUS")), value);
    if ((value & IRQ_DEBUG_STOPPED) == 0)
      fail($sformatf("IRQ_STATUS %h without DEBUG_STOPPED", value));
    apb.write(16'(registers.get("IRQ_STATUS")), IRQ_DEBUG_STOPPED);
    $display("[%0d] stopped after %0d cycles, holding %0d cycles", cycle, cycle - started,
             config_values.get("stop_hold"));
    repeat (config_values.get("stop_hold")) @(posedge clk);
    apb.write(16'(registers.get("CONTROL")), 32'h0);
    cleared = cycle;
    clear_accepted = samples.accepted;
    $display("[%0d] ENABLE cleared while stopped, %0d samples taken", cycle, clear_accepted);

    // Require every offered sample to be taken past the closed gate once the clear has reached
    // the port. No cycle is given for that, so the boundary of the dropped count is allowed.
    boundary = config_values.get("clear_boundary");
    held = 0;
    repeat (2000) begin
      @(negedge clk);
      if (cycle > cleared + boundary && sample_if.tvalid && !sample_if.tready) held++;
    end
    $display("[%0d] %0d samples taken while stopped with ENABLE clear, %0d offered cycles held",
             cycle, samples.accepted - clear_accepted, held);
    if (held != 0)
      fail($sformatf(
           "sample port held in %0d cycles while stopped with ENABLE clear, from %0d after the clear",
           held,
           boundary
           ));
    apb.write(16'(registers.get("DBG_CTRL")), 32'h2);
    repeat (10) @(posedge clk);
    debug_if.hold_allowed = 1'b0;
    $display("[%0d] continued with ENABLE clear", cycle);
  endtask

  // Clear ENABLE after a finished part, unless a stop over the clear did, wait for idle and check
  // what stays and what clears
  task automatic disable_until_idle(bit cleared);
    bit [31:0] value;
    bit [31:0] reference;
    int polls;
    if (!cleared) begin
      apb.write(16'(registers.get("CONTROL")), 32'h0);
      clear_accepted = samples.accepted;
      $display("[%0d] ENABLE cleared, %0d samples taken", cycle, clear_accepted);
    end
    polls = 0;
    do begin
      apb.read(16'(registers.get("STATUS")), value);
      polls++;
      if (polls > 200)
        fail($sformatf("STATUS.IDLE never set after ENABLE was cleared, STATUS %h", value));
      repeat (100) @(posedge clk);
    end while ((value & 32'(registers.get(
        "STATUS_IDLE"
    ))) == 0);
    apb.read(16'(registers.get("FRAME_REFERENCE_LO")), reference);
    apb.read(16'(registers.get("FRAME_REFERENCE_HI")), value);
    if (reference != 0 || value != 0)
      fail($sformatf("FRAME_REF reads %h%h while disabled", value, reference));
    apb.read(16'(registers.get("DESC_CONSUMER")), value);
    if (value != 32'(config_values.get("descriptors") + config_values.get("report_start")))
      fail($sformatf("DESC_CONSUMER reads %0d after disable", value));
    apb.read(16'(registers.get("REPORT_PRODUCER")), value);
    if (value != 32'(report_consumer))
      fail($sformatf(
           "REPORT_PRODUCER reads %0d after disable, %0d reports seen", value, report_consumer));
    latency_field_carry = scoreboard.latency_field_max;
    $display("[%0d] idle after disable, rings and statistics kept", cycle);
  endtask

  // Hold the payload stream until every payload buffer is full and a decode job waits
  task automatic release_when_full(int own_phase);
    bit [31:0] value;
    bit [31:0] queued;
    int full;
    u64_t started;
    u64_t select;
    u64_t data;
    started = cycle;
    select = config_values.get("readout_select");
    data = config_values.get("readout_data");
    forever begin
      repeat (64) @(posedge clk);
      if (aborted(own_phase)) return;
      if (cycle - started > config_values.get("payload_hold_limit"))
        fail($sformatf(
             "payload buffers never all full with a job waiting in %0d cycles",
             config_values.get(
                 "payload_hold_limit"
             )
             ));

      // Count the valid payload buffer owners, then the waiting jobs
      apb.write(16'(select), 32'(config_values.get("readout_buffers")));
      full = 0;
      for (int word = 0; word < 2; word++) begin
        apb.read(16'(data + 4 * (config_values.get("readout_payload_word") + word)), value);
        full += $countones(value & 32'(config_values.get("readout_payload_mask")));
      end
      apb.write(16'(select), 32'(config_values.get("readout_queue")));
      apb.read(16'(data), queued);
      queued &= 32'(config_values.get("readout_queue_mask"));
      if (full == int'(config_values.get("payload_buffers")) && queued != 0) break;
    end
    $display("[%0d] %0d payload buffers full and %0d jobs waiting, payload tready released", cycle,
             full, queued);
    sink.release_hold(cycle);
  endtask

  // Wait until the links and the units all hold work at once, then start the reset
  task automatic wait_in_flight(u64_t deadline);
    bit [31:0] status;
    bit [31:0] busy;
    bit read_partial;
    bit write_open;
    busy = 32'(config_values.get("busy_units"));
    while (!stream_started) @(posedge clk);
    forever begin
      apb.read(16'(registers.get("STATUS")), status);
      read_partial = memory.read_partial();
      write_open   = memory.write_open();
      if ((status & busy) == 0 && read_partial && write_open && sink.open) break;
      if (cycle > deadline)
        fail($sformatf(
             "reset condition not reached by cycle %0d: units idle %h of %h, read %0d, write %0d, payload %0d",
             deadline,
             status & busy,
             busy,
             read_partial,
             write_open,
             sink.open
             ));
    end

    // Start a debug window read, so that the reset also cuts an APB transfer in its wait states
    fork
      begin
        bit [31:0] unused;
        apb.read(16'(config_values.get("readout_select")), unused);
      end
    join_none
    repeat (2) @(posedge clk);
    if (!memory.read_partial() || !memory.write_open() || !sink.open)
      fail("a held transfer ended before the reset");
    $display(
        "[%0d] reset with %0d read beats delivered, write open, %0d payload beats sent, units busy",
        cycle, memory.read_beat, sink.beats);
  endtask

  // Wait from a cycle on for an edge that ends a cycle with a read on the AXI port, or with a
  // read data beat alone when data_only is set
  task automatic wait_for_read(u64_t from, u64_t limit, bit data_only);
    while (cycle < from || !stream_started) @(posedge clk);
    forever begin
      @(posedge clk);
      if (read_data_seen || (read_address_seen && !data_only)) break;
      if (cycle > from + limit)
        fail($sformatf("no AXI read between cycles %0d and %0d to reset in", from, from + limit));
    end
    $display("[%0d] reset after a cycle with arvalid %0d and rvalid %0d, %0d read beats delivered",
             cycle, read_address_seen, read_data_seen, memory.read_beat);
  endtask

  // Read the statistics that a stopped run must end with unchanged
  task automatic read_statistics(string path, output bit [31:0] values[string]);
    int handle;
    string line;
    string name;
    bit [31:0] address;
    bit [31:0] value;
    values.delete();
    handle = $fopen(path, "r");
    if (handle == 0) fail({"cannot open ", path});
    while ($fgets(
        line, handle
    ) > 0) begin
      if (line.len() < 2) continue;
      if ($sscanf(line, "%h %s", address, name) != 2) fail({"cannot parse ", path, ": ", line});
      apb.read(address[15:0], value);
      values[name] = value;
    end
    $fclose(handle);
    if (values.size() == 0) fail({"no statistics named in ", path});
  endtask

  // Load the next part of a case and wait for its first sample count
  task automatic start_part(string dir, string earlier);
    case_dir = dir;
    config_values.load(case_file("config.txt"));
    if (sample_count >= config_values.get("counter_start"))
      fail({earlier, " took longer than the case allows"});

    // Have the channelizer drop its queue and restart with the part's own stream
    if (config_values.get("stream_restarted") != 0) begin
      if (sample_count >= config_values.get("restart_tick"))
        fail({earlier, " ran past the channelizer restart"});
      samples.restart_at(case_file("samples.txt"), config_values.get("restart_tick"));
      $display("[%0d] channelizer restarts at tick %h, now %0d ticks behind", cycle,
               config_values.get("restart_tick"), samples.lag(sample_count));
    end
    while (sample_count < config_values.get("counter_start")) @(posedge clk);
  endtask

  // Run the case again after a reset, now with its debug program, and compare the two runs
  task automatic replay_stopped(string root, string name);
    bit [31:0] stopped_statistics[string];
    read_statistics(case_file("statistics.txt"), unstopped_statistics);
    unstopped = scoreboard;
    $display("[%0d] unstopped run done with %0d reports and %0d payloads, resetting", cycle,
             unstopped.kept_reports.size(), unstopped.kept_payloads.size());
    reset_in_traffic(int'(config_values.get("reset_length")));
    start_part({root, "/", name, "/stopped"}, "the unstopped run and the reset");
    $display("[%0d] stopped run starts", cycle);
    run_case();
    scoreboard.check_replayed();

    // Check the statistics, which the model checks in each run too
    read_statistics({root, "/", name, "/statistics.txt"}, stopped_statistics);
    foreach (unstopped_statistics[register]) begin
      if (stopped_statistics[register] != unstopped_statistics[register])
        fail($sformatf(
             "%s ends at %0d, %0d in the unstopped run",
             register,
             stopped_statistics[register],
             unstopped_statistics[register]
             ));
    end
    $display("replay: %0d statistics equal to the unstopped run", unstopped_statistics.size());
  endtask

  // Reset the instance and every link model, then access APB in the first cycle after it
  task automatic reset_in_traffic(int length, bit aligned = 0);
    bit [31:0] value;
    phase++;
    stream_started = 0;
    if (!aligned) @(posedge clk);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    samples.close();
    rst_n <= 1'b1;
    if (debug.loaded) debug.first_access_after_reset();
    apb.read(16'(registers.get("ID")), value, 1'b1);
    if (value != 32'h5042_444d)
      fail($sformatf("ID reads %h in the first cycle after reset", value));
    apb.read(16'(registers.get("DESC_CONSUMER")), value);
    if (value != 0) fail($sformatf("DESC_CONSUMER reads %0d after reset", value));
    apb.read(16'(registers.get("REPORT_PRODUCER")), value);
    if (value != 0) fail($sformatf("REPORT_PRODUCER reads %0d after reset", value));
    $display("[%0d] reset done, first-cycle APB access completed", cycle);
  endtask

  initial begin
    string root;
    string name;
    u64_t reset_at;
    bit [31:0] value;
    int uw_chunk_stops_wanted;
    bit cleared;
    if (!$value$plusargs("cases=%s", root)) fail("no +cases folder given");
    if (!$value$plusargs("case=%s", name)) fail("no +case given");
    case_dir = {root, "/", name};
    config_values = new();
    config_values.load(case_file("config.txt"));

    // Start from reset with the counter at the case's value
    cycle = 0;
    rst_n = 1'b0;
    sample_count = config_values.get("counter_start");
    frame_reference = config_values.get("frame_reference");
    frame_period = config_values.get("frame_period");
    frame_pulse = 1'b0;
    pulse_extra = 0;
    pulse_missing = 0;
    latency_field_carry = 0;
    reset_cycle = 1'b0;
    reset_cycle_last = 1'b0;
    apb = new(apb_if);
    apb.idle();
    apb.set_timing(config_values);
    memory = new(
        axi_if,
        int'(config_values.get(
            "axi_read_latency"
        )),
        int'(config_values.get(
            "axi_write_latency"
        )),
        int'(config_values.get(
            "axi_ready_max"
        ))
    );
    samples = new(sample_if);
    sink = new(payload_if, int'(config_values.get("backpressure")));
    debug = new(debug_if, sample_if, axi_if, payload_if);
    fork
      debug.watch();
    join_none
    repeat (config_values.get("reset_length")) @(posedge clk);
    rst_n <= 1'b1;
    reset_at = config_values.get("reset_at");

    if (reset_at != 0) begin
      // Interrupted first run, then the full case again after reset
      fork
        run_case();
      join_none
      if (config_values.get("reset_trigger") != 0) begin
        wait_in_flight(reset_at);
        reset_in_traffic(int'(config_values.get("reset_length")), 1'b1);
      end else if (config_values.get("reset_on_read") != 0) begin
        wait_for_read(reset_at, config_values.get("reset_on_read"), config_values.get(
                      "reset_on_read_data") != 0);
        reset_in_traffic(int'(config_values.get("reset_length")), 1'b1);
      end else begin
        while (cycle < reset_at) @(posedge clk);
        $display("[%0d] reset in mid-traffic", cycle);
        reset_in_traffic(int'(config_values.get("reset_length")));
      end
      case_dir = {root, "/", name, "/after_reset"};
      config_values.load(case_file("config.txt"));
      if (sample_count >= config_values.get("counter_start"))
        fail("reset took longer than the case allows");
      while (sample_count < config_values.get("counter_start")) @(posedge clk);
    end
    run_case();
    if (config_values.get("replay") != 0) replay_stopped(root, name);

    // Second part after ENABLE is cleared and set again, without a reset
    if (config_values.get("reenable") != 0) begin
      cleared = config_values.get("stop_over_disable") != 0;
      if (cleared) stop_over_disable();
      disable_until_idle(cleared);
      start_part({root, "/", name, "/after_enable"}, "disable and idle");
      $display("[%0d] enabling again", cycle);
      run_case();
    end

    // Require the stops and steps that a case places in chunks that hold a UW alone
    if ($value$plusargs("uw_chunk_stops=%d", uw_chunk_stops_wanted)) begin
      $display("measure: %0d stops or steps while a UW chunk was in progress",
               pbd_tb_pkg::uw_chunk_stops);
      if (pbd_tb_pkg::uw_chunk_stops < uw_chunk_stops_wanted)
        fail($sformatf(
             "%0d stops or steps while a UW chunk was in progress, the case needs %0d",
             pbd_tb_pkg::uw_chunk_stops,
             uw_chunk_stops_wanted
             ));
    end
    $display("TEST PASSED");
    $finish;
  end

  // Check that every output stays low in each cycle after an edge with reset sampled low
  property p_low_in_reset;
    @(posedge clk) reset_cycle |-> !sample_if.tready && !axi_if.rready && !axi_if.bready &&
        !apb_if.pready && !apb_if.pslverr && !irq && !debug_event_out;
  endproperty
  assert property (p_low_in_reset)
  else begin
    $display(
        "ERROR: [%0d] in reset: tready %0d rready %0d bready %0d pready %0d pslverr %0d irq %0d debug %0d",
        cycle, $sampled(sample_if.tready), $sampled(axi_if.rready), $sampled(axi_if.bready),
        $sampled(apb_if.pready), $sampled(apb_if.pslverr), $sampled(irq), $sampled(
                                                                              debug_event_out));
    $fatal(1);
  end

  // Check that no valid rises before the cycle after the release edge has passed
  property p_valid_after_release;
    @(posedge clk) reset_cycle || reset_cycle_last |-> !axi_if.awvalid && !axi_if.wvalid &&
        !axi_if.arvalid && !payload_if.tvalid;
  endproperty
  assert property (p_valid_after_release)
  else begin
    $display(
        "ERROR: [%0d] in reset or right after it: awvalid %0d wvalid %0d arvalid %0d tvalid %0d",
        cycle, $sampled(axi_if.awvalid), $sampled(axi_if.wvalid), $sampled(axi_if.arvalid),
        $sampled(payload_if.tvalid));
    $fatal(1);
  end

  // Check that the readies are up in the cycle after the release edge
  property p_ready_after_release;
    @(posedge clk) !reset_cycle && reset_cycle_last |-> sample_if.tready && axi_if.rready &&
        axi_if.bready;
  endproperty
  assert property (p_ready_after_release)
  else begin
    $display("ERROR: [%0d] after reset: tready %0d rready %0d bready %0d", cycle,
             $sampled(sample_if.tready), $sampled(axi_if.rready), $sampled(axi_if.bready));
    $fatal(1);
  end

endmodule
