// Top-level debug program player

package pbd_tb_debug_pkg;
  import pbd_tb_pkg::*;

  typedef bit [255:0] object_t;

  typedef struct {
    int index;
    object_t value;
    object_t mask;
  } context_expect_t;

  typedef struct {
    int   index;
    int   carrier;
    u64_t effective;
    int   rate;
  } rate_change_t;

  localparam int OBJECT_CONTEXT = 0;
  localparam int OBJECT_CARRIER = 1;
  localparam int OBJECT_POOL = 2;
  localparam int OBJECT_BUFFERS = 3;
  localparam int OBJECT_QUEUE = 4;
  localparam int OBJECT_ENGINE = 6;
  localparam bit [31:0] CTRL_STOP = 32'h1;
  localparam bit [31:0] CTRL_CONTINUE = 32'h2;
  localparam bit [31:0] CTRL_STEP = 32'h4;
  localparam bit [31:0] CTRL_KEEP = 32'h003f_0100;
  localparam bit [31:0] STATUS_STOPPED = 32'h1;
  localparam bit [31:0] STATUS_STOP_PENDING = 32'h2;
  localparam bit [31:0] IRQ_DEBUG_STOPPED = 32'h10;
  localparam bit [31:0] EVENT_COMMAND = 32'h10;
  localparam bit [31:0] EVENT_EXTERNAL = 32'h20;
  localparam u64_t NEVER = 64'hffff_ffff_ffff_ffff;
  localparam u64_t RATE_MARGIN = 1024;
  localparam int RATE_CHANGE_PENDING_MAX = 3;
  localparam int OPEN_GATE_WATCH = 512;

  // Plays a case's debug program and checks the ports while the instance is stopped
  class DebugProgram;
    virtual pbd_tb_debug_if dvif;
    virtual pbd_tb_sample_if svif;
    virtual pbd_tb_axi_if avif;
    virtual pbd_tb_payload_if pvif;
    ApbDriver apb;
    KeyValues names;
    KeyValues registers;
    Scoreboard scoreboard;
    AxiMemory memory;
    SampleDriver samples;
    PayloadSink sink;
    u64_t report_base;
    int report_log2;
    string case_dir;

    string lines[$];
    int next_line;
    bit loaded;
    bit finished;
    bit aborted;
    context_expect_t contexts[int];
    rate_change_t rate_changes[$];
    bit [31:0] ctrl_shadow;

    // Port state seen by the monitor
    u64_t last_tick[8];
    bit tick_seen[8];
    int events_seen;
    u64_t expected_pulses[$];
    bit event_out_last;
    bit arvalid_last;
    bit awvalid_last;
    u64_t strict_from;
    u64_t stopped_from;
    u64_t strict_until;
    u64_t frame_reference;
    u64_t anchor_cycle;
    bit stop_possible;
    int payload_granularity;
    bit symbol_coarse;
    bit [31:0] event_select;
    int payload_monitor_carrier;
    int steps;
    int pending_fallbacks;
    int event_out_delay;

    // Readout results
    int live[int];
    bit context_live[32];
    bit published[int];

    function new(virtual pbd_tb_debug_if dvif, virtual pbd_tb_sample_if svif,
                 virtual pbd_tb_axi_if avif, virtual pbd_tb_payload_if pvif);
      this.dvif = dvif;
      this.svif = svif;
      this.avif = avif;
      this.pvif = pvif;
      dvif.event_in = 1'b0;
      dvif.hold_allowed = 1'b0;
      loaded = 0;
      clear();
    endfunction

    function void clear();
      finished = 0;
      aborted = 0;
      ctrl_shadow = 0;
      events_seen = 0;
      expected_pulses.delete();
      event_out_last = 0;
      strict_from = NEVER;
      stopped_from = NEVER;
      strict_until = NEVER;
      anchor_cycle = NEVER;
      stop_possible = 0;
      payload_granularity = 0;
      symbol_coarse = 0;
      event_select = 0;
      payload_monitor_carrier = -1;
      steps = 0;
      pending_fallbacks = 0;
      foreach (tick_seen[carrier]) tick_seen[carrier] = 0;
      dvif.hold_allowed = 1'b0;
    endfunction

    // Read the program and its expectations, when the case has one
    function void load(string case_dir, ApbDriver apb, KeyValues registers, Scoreboard scoreboard,
                       AxiMemory memory, SampleDriver samples, PayloadSink sink, u64_t report_base,
                       int report_log2);
      int handle;
      string line;
      this.case_dir = case_dir;
      this.apb = apb;
      this.registers = registers;
      this.scoreboard = scoreboard;
      this.memory = memory;
      this.samples = samples;
      this.sink = sink;
      this.report_base = report_base;
      this.report_log2 = report_log2;
      lines.delete();
      contexts.delete();
      rate_changes.delete();
      next_line = 0;
      clear();
      handle = $fopen({case_dir, "/debug.txt"}, "r");
      loaded = handle != 0;
      if (!loaded) return;
      while ($fgets(line, handle) > 0) if (line.len() >= 2) lines.push_back(line);
      $fclose(handle);
      names = new();
      names.load({case_dir, "/debug_regs.txt"});
      event_out_delay = int'(names.get("EVENT_OUT_DELAY"));
      load_contexts({case_dir, "/contexts.txt"});
      $display("debug: program of %0d steps, %0d accepted bursts", lines.size(), contexts.size());
    endfunction

    function void load_contexts(string path);
      int handle;
      string line;
      string kind;
      handle = $fopen(path, "r");
      if (handle == 0) fail({"cannot open ", path});
      while ($fgets(
          line, handle
      ) > 0) begin
        if (line.len() < 2) continue;
        void'($sscanf(line, "%s", kind));
        if (kind == "A") begin
          context_expect_t expected;
          if ($sscanf(line, "A %h %h %h", expected.index, expected.value, expected.mask) != 3)
            fail({"cannot parse ", line});
          contexts[expected.index] = expected;
        end else if (kind == "K") begin
          rate_change_t change;
          if ($sscanf(
                  line, "K %h %h %h %h", change.index, change.carrier, change.effective, change.rate
              ) != 4)
            fail({"cannot parse ", line});
          rate_changes.push_back(change);
        end else fail({"cannot parse ", line});
      end
      $fclose(handle);
    endfunction

    function bit [15:0] reg_address(string name, int index = 0);
      return 16'(names.get(name) + u64_t'(index) * 4);
    endfunction

    // Check the ports every cycle
    task automatic watch();
      fork
        forever begin
          @(negedge dvif.clk);
          if (dvif.rst_n && svif.tvalid && svif.tready) begin
            last_tick[samples.next_carrier] = samples.next_tick;
            tick_seen[samples.next_carrier] = 1;
            if (svif.tuser[0] && dvif.sample_count > frame_reference && anchor_cycle == NEVER)
              anchor_cycle = dvif.cycle;
          end
        end
      join_none
      forever begin
        u64_t now;
        @(posedge dvif.clk);
        now = dvif.cycle;
        if (!dvif.rst_n) begin
          if (loaded && !aborted) $display("[%0d] debug: program ends at reset", now);
          aborted = 1;
          dvif.event_in = 1'b0;
          dvif.hold_allowed = 1'b0;
          strict_from = NEVER;
          stopped_from = NEVER;
          anchor_cycle = NEVER;
          event_out_last = 0;
          expected_pulses.delete();
          continue;
        end

        // Check o_debug_event width and expected pulses
        if (dvif.event_out) begin
          if (event_out_last) fail($sformatf("o_debug_event high for two cycles at %0d", now));
          if (event_select == 0)
            fail($sformatf("o_debug_event at %0d with no source selected", now));
          events_seen++;
        end
        event_out_last = dvif.event_out;

        // Expect a pulse after the last beat of each packet that the payload monitor watches
        if (pvif.tvalid && pvif.tready && pvif.tlast && int'(pvif.tid) == payload_monitor_carrier)
          expect_pulse(now + event_out_delay);
        while (expected_pulses.size() != 0 && expected_pulses[0] <= now) begin
          if (expected_pulses[0] == now && !dvif.event_out)
            fail($sformatf(
                 "o_debug_event low at %0d, %0d cycles after its source", now, event_out_delay));
          void'(expected_pulses.pop_front());
        end

        // Check that nothing passes while stopped
        if (now >= strict_from && now <= strict_until) begin
          // Sample input takes every beat up to the first marker after the reference and may
          // take more in the two cycles after it. From then on it may stay open only until
          // STOPPED while a symbol gate finishes its unit.
          if (anchor_cycle == NEVER) begin
            if (svif.tvalid && !svif.tready)
              fail($sformatf("sample held at %0d in a debug stop before the first marker", now));
          end else if (now > anchor_cycle + 2 && svif.tready &&
                       (!symbol_coarse || now >= stopped_from)) begin
            fail($sformatf("s_axis_sample_tready high at %0d in a debug stop", now));
          end
          if (avif.arvalid && !arvalid_last)
            fail($sformatf("read address presented at %0d in a debug stop", now));
          if (avif.awvalid && !awvalid_last)
            fail($sformatf("write address presented at %0d in a debug stop", now));
        end
        if (now >= stopped_from && now <= strict_until) begin
          if (avif.arvalid && avif.arready)
            fail($sformatf("read address issued at %0d while stopped", now));
          if (avif.awvalid && avif.awready)
            fail($sformatf("write address issued at %0d while stopped", now));
          if (pvif.tvalid && pvif.tready)
            fail($sformatf("payload beat passed at %0d while stopped", now));
        end
        if (strict_until != NEVER && now > strict_until) begin
          strict_from  = NEVER;
          stopped_from = NEVER;
          strict_until = NEVER;
          if (!stop_possible) dvif.hold_allowed = 1'b0;
        end
        arvalid_last = avif.arvalid;
        awvalid_last = avif.awvalid;
      end
    endtask

    // Play the program line by line
    task automatic run();
      if (!loaded) return;
      while (next_line < lines.size()) begin
        if (aborted) return;
        execute(lines[next_line]);
        next_line++;
      end
      finished = 1;
      $display("[%0d] debug: program done", dvif.cycle);
    endtask

    task automatic execute(string line);
      string op;
      u64_t first;
      u64_t second;
      u64_t third;
      int count;
      void'($sscanf(line, "%s", op));
      case (op)
        "T": begin
          if ($sscanf(line, "T %h", first) != 1) fail({"cannot parse ", line});
          while (dvif.sample_count < first && !aborted) @(posedge dvif.clk);
          $display("[%0d] debug: tick %h reached", dvif.cycle, first);
        end
        "B": begin
          if ($sscanf(line, "B %h", first) != 1) fail({"cannot parse ", line});
          while (scoreboard.received_payloads < int'(first) && !aborted) @(posedge dvif.clk);
        end
        "N": begin
          if ($sscanf(line, "N %h", first) != 1) fail({"cannot parse ", line});
          while (scoreboard.received_reports < int'(first) && !aborted) @(posedge dvif.clk);
          $display("[%0d] debug: %0d reports in", dvif.cycle, first);
        end
        "S": stop_command();
        "WS": begin
          if ($sscanf(line, "WS %h %h %h", first, second, third) != 3)
            fail({"cannot parse ", line});
          wait_stopped(first, 32'(second), third != 0);
        end
        "H": begin
          if ($sscanf(line, "H %h", first) != 1) fail({"cannot parse ", line});
          $display("[%0d] debug: holding %0d cycles", dvif.cycle, first);
          repeat (first) begin
            if (aborted) break;
            @(posedge dvif.clk);
          end
        end
        "C": continue_command();
        "PE": begin
          if ($sscanf(line, "PE %h %h", first, second) != 2) fail({"cannot parse ", line});
          step_to_end(int'(first), second);
        end
        "P": begin
          if ($sscanf(line, "P %h %h", first, second) != 2) fail({"cannot parse ", line});
          single_step(int'(first), second);
        end
        "SC": begin
          if ($sscanf(line, "SC %h", first) != 1) fail({"cannot parse ", line});
          if (steps != int'(first))
            fail($sformatf("%0d single steps ended, the model expects %0d", steps, first));
        end
        "W": begin
          if ($sscanf(line, "W %h %h", first, second) != 2) fail({"cannot parse ", line});
          write_register(16'(first), 32'(second));
        end
        "R": begin
          bit [31:0] value;
          if ($sscanf(line, "R %h %h %h", first, second, third) != 3) fail({"cannot parse ", line});
          apb.read(16'(first), value);
          $display("[%0d] debug: register %h reads %h", dvif.cycle, first, value);
          if ((value & 32'(third)) != (32'(second) & 32'(third)))
            fail(
                $sformatf(
                "debug register %h reads %h, expected %h under mask %h", first, value, second, third
                ));
        end
        "PM": begin
          if ($sscanf(line, "PM %h", first) != 1) fail({"cannot parse ", line});
          payload_monitor_carrier = int'(first);
        end
        "G": begin
          if ($sscanf(line, "G %h", first) != 1) fail({"cannot parse ", line});
          payload_granularity = int'(first);
        end
        "EO": begin
          if ($sscanf(line, "EO %h", first) != 1) fail({"cannot parse ", line});
          event_select = 32'(first);
        end
        "I": external_event();
        "E": begin
          if ($sscanf(line, "E %h", first) != 1) fail({"cannot parse ", line});
          if (events_seen != int'(first))
            fail($sformatf("%0d o_debug_event pulses, the model expects %0d", events_seen, first));
          $display("[%0d] debug: %0d o_debug_event pulses as expected", dvif.cycle, events_seen);
        end
        "M": begin
          if ($sscanf(line, "M %h %h", first, second) != 2) fail({"cannot parse ", line});
          check_trigger(int'(first), second != 0);
        end
        "Q": begin
          if ($sscanf(line, "Q %h", first) != 1) fail({"cannot parse ", line});
          check_state(int'(first));
        end
        "BB": begin
          if ($sscanf(line, "BB %h", first) != 1) fail({"cannot parse ", line});
          back_to_back(int'(first));
        end
        "QL": live_readout(line);
        "L": begin
          if ($sscanf(line, "L %h %h", first, second) != 2) fail({"cannot parse ", line});
          marker_lead(first, second);
        end
        "Z": while (!aborted) @(posedge dvif.clk);
        default: fail({"unknown debug step ", line});
      endcase
    endtask

    task automatic write_register(bit [15:0] address, bit [31:0] value);
      bit [1:0] fields[3];
      fields = '{value[1:0], value[5:4], value[7:6]};

      // Note whether DATAPATH_SYMBOL, TRACK_SYMBOL or DEMAP_LLR stops at a unit end
      if (address == reg_address("DBG_GRANULARITY", 1)) begin
        symbol_coarse = 0;
        foreach (fields[index]) begin
          if (fields[index] == 2'd1 || fields[index] == 2'd2) symbol_coarse = 1;
        end
      end

      if (address == reg_address("DBG_CTRL")) begin
        ctrl_shadow = value & CTRL_KEEP;
        if (value[8]) begin
          stop_possible = 1;
          dvif.hold_allowed = 1'b1;
        end
      end
      if (address >= reg_address(
              "MON_CTRL"
          ) && address < reg_address(
              "MON_CTRL"
          ) + 16'h80 && (address - reg_address(
              "MON_CTRL"
          )) % 32 == 0 && value[0] && value[12]) begin
        stop_possible = 1;
        dvif.hold_allowed = 1'b1;
      end
      apb.write(address, value);
    endtask

    // Raise the APB stop command and note its access cycle
    task automatic stop_command();
      u64_t access_cycle;
      dvif.hold_allowed = 1'b1;
      apb.write(reg_address("DBG_CTRL"), ctrl_shadow | CTRL_STOP);
      access_cycle = dvif.cycle;
      $display("[%0d] debug: stop command", access_cycle);
      strict_from  = access_cycle + names.get("EVENT_LATENCY");
      strict_until = NEVER;
      if (event_select & EVENT_COMMAND) expect_pulse(access_cycle + event_out_delay);
    endtask

    // Pulse i_debug_event for one cycle
    task automatic external_event();
      u64_t source_cycle;
      dvif.hold_allowed = 1'b1;
      @(posedge dvif.clk);
      dvif.event_in <= 1'b1;
      @(posedge dvif.clk);
      source_cycle = dvif.cycle;
      dvif.event_in <= 1'b0;
      $display("[%0d] debug: i_debug_event pulse", source_cycle);
      if (event_select & EVENT_EXTERNAL) expect_pulse(source_cycle + event_out_delay);
      if (ctrl_shadow[8]) begin
        strict_from  = source_cycle + names.get("EVENT_LATENCY");
        strict_until = NEVER;
      end
    endtask

    // Keep expected pulse cycles in order
    function void expect_pulse(u64_t at);
      int position;
      position = 0;
      while (position < expected_pulses.size() && expected_pulses[position] < at) position++;
      expected_pulses.insert(position, at);
    endfunction

    task automatic continue_command();
      u64_t access_cycle;
      bit [31:0] status;
      apb.write(reg_address("DBG_CTRL"), ctrl_shadow | CTRL_CONTINUE);
      access_cycle = dvif.cycle;
      strict_until = access_cycle + names.get("EVENT_LATENCY") - 1;
      $display("[%0d] debug: continue", access_cycle);

      // Check that STOPPED falls once the continue has reached the gates
      repeat (names.get("EVENT_LATENCY") + 2) @(posedge dvif.clk);
      apb.read(reg_address("DBG_STATUS"), status);
      if (status & (STATUS_STOPPED | STATUS_STOP_PENDING))
        fail($sformatf("DBG_STATUS %h after a continue", status));
    endtask

    // Poll until the instance is stopped, then check what a stop must show
    task automatic wait_stopped(u64_t limit, bit [31:0] cause, bit fallback = 0);
      bit [31:0] status;
      bit [31:0] gates;
      bit [31:0] gates_high;
      bit [3:0] port_gates;
      u64_t start;
      start = dvif.cycle;
      forever begin
        apb.read(reg_address("DBG_STATUS"), status);
        if (aborted) return;
        if (status & STATUS_STOPPED) break;
        if (dvif.cycle - start > limit) begin
          if (!fallback || !(status & STATUS_STOP_PENDING))
            fail($sformatf(
                 "stop not complete after %0d cycles, DBG_STATUS %h", dvif.cycle - start, status));

          // Set every gate to element, which must end a stop that waits on a held beat
          apb.read(reg_address("DBG_GATE_STOPPED"), gates);
          apb.read(reg_address("DBG_GATE_STOPPED", 1), gates_high);
          $display(
              "[%0d] debug: stop pending after %0d cycles, open gates %h and %0d above 31, %s",
              dvif.cycle, dvif.cycle - start, ~gates, !gates_high[0], "every gate set to element");
          for (int index = 0; index < 3; index++) begin
            apb.write(reg_address("DBG_GRANULARITY", index), 32'h0);
          end
          payload_granularity = 0;
          symbol_coarse = 0;
          pending_fallbacks++;
          fallback = 0;
          start = dvif.cycle;
        end
        repeat (16) @(posedge dvif.clk);
      end
      stopped_from = dvif.cycle;
      if (strict_from > stopped_from) strict_from = stopped_from;
      strict_until = NEVER;
      dvif.hold_allowed = 1'b1;
      $display("[%0d] debug: stopped after %0d cycles, DBG_STATUS %h", stopped_from,
               stopped_from - start, status);
      if (status & STATUS_STOP_PENDING) fail("DBG_STATUS shows STOPPED and STOP_PENDING together");
      if ((status & cause) != cause)
        fail($sformatf("DBG_STATUS %h lacks the stop cause %h", status, cause));
      apb.read(reg_address("DBG_GATE_STOPPED"), gates);
      apb.read(reg_address("DBG_GATE_STOPPED", 1), gates_high);
      port_gates = gates[3:0];

      // SAMPLE_IN may stay open while it offers a sample that the stopped ingest does not take
      if (svif.tvalid && !svif.tready) port_gates[0] = 1'b1;
      if (port_gates != 4'hf || gates_high[31:1] != 0)
        fail($sformatf("DBG_GATE_STOPPED reads %h %h while stopped", gates_high, gates));

      // An inner gate may stay open while it offers a beat that its stopped consumer does not
      // take. Require that nothing moves: STOPPED stays set and the same gates stay open.
      if (gates != 32'hffff_ffff || gates_high != 32'h1) begin
        bit [31:0] gates_again;
        bit [31:0] gates_high_again;
        $display("[%0d] debug: gates %h %h still open while stopped, checking they hold",
                 dvif.cycle, ~gates_high & 32'h1, ~gates);
        repeat (OPEN_GATE_WATCH) @(posedge dvif.clk);
        apb.read(reg_address("DBG_STATUS"), status);
        apb.read(reg_address("DBG_GATE_STOPPED"), gates_again);
        apb.read(reg_address("DBG_GATE_STOPPED", 1), gates_high_again);
        if (!(status & STATUS_STOPPED) || gates_again != gates || gates_high_again != gates_high)
          fail($sformatf(
               "DBG_STATUS %h and DBG_GATE_STOPPED %h %h %0d cycles after %h %h",
               status,
               gates_high_again,
               gates_again,
               OPEN_GATE_WATCH,
               gates_high,
               gates
               ));
      end
      if (payload_granularity != 0 && sink.open)
        fail("payload packet left open by a stop at packet granularity");
      apb.read(16'(registers.get("IRQ_STATUS")), status);
      if (!(status & IRQ_DEBUG_STOPPED))
        fail($sformatf("IRQ_STATUS %h without DEBUG_STOPPED while stopped", status));
      apb.write(16'(registers.get("IRQ_STATUS")), IRQ_DEBUG_STOPPED);
    endtask

    // Step once on one gate and wait for the end of the step
    task automatic single_step(int gate, u64_t limit);
      bit [31:0] count;
      u64_t start;
      stop_possible = 1;
      dvif.hold_allowed = 1'b1;
      ctrl_shadow = (ctrl_shadow & ~32'h003f_0000) | (32'(gate) << 16);
      apb.write(reg_address("DBG_CTRL"), ctrl_shadow);
      apb.write(reg_address("DBG_CTRL"), ctrl_shadow | CTRL_STEP);
      strict_until = dvif.cycle + names.get("EVENT_LATENCY") - 1;
      start = dvif.cycle;
      $display("[%0d] debug: single step on gate %0d", start, gate);
      forever begin
        apb.read(reg_address("DBG_STEP_COUNT"), count);
        if (aborted) return;
        if (count > 32'(steps + 1))
          fail($sformatf("DBG_STEP_COUNT %0d after %0d steps", count, steps + 1));
        if (count == 32'(steps + 1)) break;
        if (dvif.cycle - start > limit)
          fail($sformatf("single step on gate %0d not ended after %0d cycles", gate, limit));
        repeat (16) @(posedge dvif.clk);
      end
      steps++;
      $display("[%0d] debug: step %0d on gate %0d ended after %0d cycles", dvif.cycle, steps, gate,
               dvif.cycle - start);
    endtask

    // Step on one gate until every report is in
    task automatic step_to_end(int gate, u64_t limit);
      bit [31:0] count;
      bit [31:0] status;
      u64_t start;
      stop_possible = 1;
      dvif.hold_allowed = 1'b1;

      // Name the step gate and clear its pass count while stopped
      ctrl_shadow = (ctrl_shadow & ~32'h003f_0000) | (32'(gate) << 16);
      apb.write(reg_address("DBG_CTRL"), ctrl_shadow);
      apb.write(reg_address("DBG_PASS_COUNT"), 32'h0);
      forever begin
        if (scoreboard.complete() || aborted) break;
        apb.write(reg_address("DBG_CTRL"), ctrl_shadow | CTRL_STEP);
        strict_until = dvif.cycle + names.get("EVENT_LATENCY") - 1;
        start = dvif.cycle;
        forever begin
          repeat (32) @(posedge dvif.clk);
          if (aborted || scoreboard.complete()) break;
          apb.read(reg_address("DBG_STEP_COUNT"), count);
          if (count > 32'(steps + 1))
            fail($sformatf("DBG_STEP_COUNT %0d after %0d steps", count, steps + 1));
          if (count == 32'(steps + 1)) begin
            apb.read(reg_address("DBG_STATUS"), status);
            if (status & STATUS_STOPPED) break;
          end
          if (dvif.cycle - start > limit)
            fail($sformatf(
                 "single step %0d on gate %0d not ended after %0d cycles", steps + 1, gate, limit));
        end
        if (aborted || scoreboard.complete()) break;
        steps++;
        $display("[%0d] debug: step %0d ended after %0d cycles", dvif.cycle, steps,
                 dvif.cycle - start);
        wait_stopped(1000, 32'(names.get("STOP_CAUSE_STEP")));
      end
      if (aborted) return;

      // Count a step that ended with the last report, and leave the instance running
      apb.read(reg_address("DBG_STEP_COUNT"), count);
      if (count == 32'(steps + 1)) begin
        steps++;
        wait_stopped(1000, 32'(names.get("STOP_CAUSE_STEP")));
        continue_command();
      end
      $display("[%0d] debug: run complete after %0d steps, DBG_STEP_COUNT %0d", dvif.cycle, steps,
               count);
      if (count != 32'(steps)) fail($sformatf("DBG_STEP_COUNT %0d after %0d steps", count, steps));
    endtask

    // Run the next lines of the program as back-to-back transfers
    task automatic back_to_back(int count);
      apb_transfer_t transfers[$];
      for (int number = 0; number < count; number++) begin
        apb_transfer_t item;
        string text;
        string kind;
        int fields;
        u64_t address;
        u64_t value;
        u64_t mask;
        next_line++;
        if (next_line >= lines.size()) fail("back-to-back run longer than the program");
        text = lines[next_line];
        void'($sscanf(text, "%s", kind));
        item = '{default: 0};
        case (kind)
          "W": begin
            fields = $sscanf(text, "W %h %h", address, value);
            item.write = 1;
            item.data = 32'(value);
          end
          "R": begin
            fields = $sscanf(text, "R %h %h %h", address, value, mask) - 1;
            item.expected = 32'(value);
            item.mask = 32'(mask);
          end
          "E": begin
            fields = $sscanf(text, "E %h", address) + 1;
            item.error = 1;
          end
          "EW": begin
            fields = $sscanf(text, "EW %h %h", address, value);
            item.write = 1;
            item.data = 32'(value);
            item.error = 1;
          end
          default: fields = 0;
        endcase
        if (fields != 2) fail({"cannot parse ", text});
        item.address = 16'(address);
        transfers.push_back(item);
      end
      apb.chain(transfers);
      $display("[%0d] debug: %0d back-to-back transfers checked", dvif.cycle, count);
    endtask

    // Read one context back to back: select, eight data words, then the first two again
    task automatic read_context_live(int number, output object_t value, output bit steady);
      apb_transfer_t transfers[$];
      apb_transfer_t item;
      bit [31:0] words[10];
      item = '{default: 0};
      item.write = 1;
      item.address = reg_address("DBG_READ_SELECT");
      item.data = (32'(number) << 8) | 32'(OBJECT_CONTEXT);
      transfers.push_back(item);
      for (int part = 0; part < 10; part++) begin
        item = '{default: 0};
        item.address = reg_address("DBG_READ_DATA", part % 8);
        transfers.push_back(item);
      end
      apb.chain_read(transfers, names.get("DATA_DELAY"), words);
      for (int part = 0; part < 8; part++) value[32*part+:32] = words[part];
      steady = words[8] == words[0] && words[9] == words[1];
    endtask

    // Read the context table while bursts run and check it against the accepted descriptors
    task automatic live_readout(string line);
      int expected[$];
      int count;
      int offset;
      int index;
      int seen[int];
      object_t value;
      bit steady;
      bit [31:0] gates;
      string rest;
      if ($sscanf(line, "QL %h", count) != 1) fail({"cannot parse ", line});
      rest   = line.substr(3, line.len() - 1);
      offset = 0;
      for (int number = 0; number <= count; number++) begin
        int parsed;
        while (offset < rest.len() && rest[offset] == " ") offset++;
        if ($sscanf(rest.substr(offset, rest.len() - 1), "%h", parsed) != 1)
          fail({"cannot parse ", line});
        if (number > 0) expected.push_back(parsed);
        while (offset < rest.len() && rest[offset] != " ") offset++;
      end

      // Gates stay open and nothing stops while the table is read
      apb.read(reg_address("DBG_GATE_STOPPED"), gates);
      if (gates != 0) fail($sformatf("DBG_GATE_STOPPED[0] reads %h while running", gates));
      for (int number = 0; number < int'(names.get("NUM_CONTEXTS")); number++) begin
        read_context_live(number, value, steady);
        if (!steady) begin
          $display("[%0d] debug: context %0d changed during its read, reading again", dvif.cycle,
                   number);
          read_context_live(number, value, steady);
          if (!steady) fail($sformatf("context %0d changed during two reads in a row", number));
        end
        if (!value[0]) continue;
        index = int'(value[67:36]);
        if (!contexts.exists(index))
          fail($sformatf(
               "running, context %0d holds descriptor %0d, which the model rejects", number, index
               ));
        if ((value & contexts[index].mask) != contexts[index].value)
          fail($sformatf(
               "running, context %0d reads %h, the model expects %h under mask %h",
               number,
               value,
               contexts[index].value,
               contexts[index].mask
               ));
        if (seen.exists(index))
          fail($sformatf(
               "running, descriptor %0d in contexts %0d and %0d", index, seen[index], number));
        seen[index] = number;
      end
      foreach (expected[number]) begin
        if (!seen.exists(expected[number]))
          fail($sformatf(
               "burst of descriptor %0d is in flight but holds no context", expected[number]));
      end
      apb.read(reg_address("DBG_STATUS"), gates);
      if (gates & (STATUS_STOPPED | STATUS_STOP_PENDING))
        fail($sformatf("DBG_STATUS %h after a readout while running", gates));
      $display("[%0d] debug: %0d live contexts read while running, all %0d bursts in flight found",
               dvif.cycle, seen.size(), expected.size());
    endtask

    // Read one object of the state readout
    task automatic read_object(int object, int index, output object_t value);
      bit [31:0] word;
      apb.write(reg_address("DBG_READ_SELECT"), (32'(index) << 8) | 32'(object));
      repeat (names.get("DATA_DELAY") + 1) @(posedge dvif.clk);
      for (int part = 0; part < 8; part++) begin
        apb.read(reg_address("DBG_READ_DATA", part), word);
        value[32*part+:32] = word;
      end
    endtask

    // Descriptor indices of every published report
    task automatic collect_published(output int produced_count);
      bit [31:0] produced;
      int found;
      published.delete();
      apb.read(16'(registers.get("REPORT_PRODUCER")), produced);
      foreach (scoreboard.reports[index]) if (scoreboard.reports[index].seen) published[index] = 1;
      found = published.size();
      for (u64_t slot = 0; slot < (u64_t'(1) << report_log2); slot++) begin
        word_t low;
        low = memory.peek(report_base + slot * 32);
        if (low != {4{32'ha5a5_a5a5}}) begin
          published[int'(low[95:64])] = 1;
          found++;
        end
      end
      produced_count = int'(produced);
      if (found != produced_count)
        fail($sformatf(
             "%0d reports in the ring or checked, REPORT_PRODUCER %0d while stopped",
             found,
             produced_count
             ));
    endtask

    // Check the burst context table, carriers, pages and buffers against the model
    task automatic check_state(int objects);
      bit [31:0] fetched;
      bit [31:0] pages_register;
      int waiting;
      int produced;
      int uncertain_from;
      object_t value;
      int pages_in_use;
      int pages_held;
      bit llr_owner[32];
      bit payload_owner[32];
      apb.read(16'(registers.get("DESC_CONSUMER")), fetched);
      collect_published(produced);

      // Descriptors behind an unreported rejection or acknowledgement may not be checked yet
      uncertain_from = int'(fetched);
      for (int index = 0; index < int'(fetched); index++) begin
        if (!contexts.exists(index) && !published.exists(index)) begin
          uncertain_from = index;
          break;
        end
      end

      // Check every context against the accepted descriptors
      live.delete();
      for (int number = 0; number < 32; number++) begin
        int index;
        read_object(OBJECT_CONTEXT, number, value);
        context_live[number] = value[0];
        if (!value[0]) continue;
        index = int'(value[67:36]);
        if (!contexts.exists(index))
          fail($sformatf("context %0d holds descriptor %0d, which the model rejects", number, index
               ));
        if ((value & contexts[index].mask) != contexts[index].value)
          fail($sformatf(
               "context %0d reads %h, the model expects %h under mask %h",
               number,
               value,
               contexts[index].value,
               contexts[index].mask
               ));
        if (live.exists(index))
          fail($sformatf("descriptor %0d in contexts %0d and %0d", index, live[index], number));
        if (index >= int'(fetched))
          fail($sformatf("context %0d holds descriptor %0d, not fetched yet", number, index));
        if (published.exists(index))
          fail($sformatf("context %0d holds descriptor %0d after its report", number, index));
        live[index] = number;
      end
      foreach (contexts[index]) begin
        if (index < uncertain_from && !published.exists(index) && !live.exists(index))
          fail($sformatf("accepted descriptor %0d has no context while stopped", index));
      end
      $display("[%0d] debug: %0d live contexts, %0d fetched, %0d reported", dvif.cycle,
               live.size(), fetched, produced);

      // Check each carrier's stream time and rate state
      for (int carrier = 0; carrier < 8; carrier++) begin
        if (!objects[1] || !tick_seen[carrier]) continue;
        read_object(OBJECT_CARRIER, carrier, value);
        check_carrier(carrier, value, fetched);
      end

      // Check that pages belong to live bursts and add up
      pages_held   = 0;
      pages_in_use = -1;
      for (int number = 0; number < 32 && objects[2]; number++) begin
        read_object(OBJECT_POOL, number, value);
        if (pages_in_use < 0) pages_in_use = int'(value[7:0]);
        if (int'(value[7:0]) != pages_in_use)
          fail($sformatf("pool page count changes between reads while stopped"));
        if (int'(value[7:0]) + int'(value[15:8]) != int'(names.get("NUM_PAGES")))
          fail($sformatf("%0d pages in use and %0d free", value[7:0], value[15:8]));
        if (value[23:16] != 0 && !context_live[number])
          fail($sformatf("context %0d holds %0d pages but is not in use", number, value[23:16]));
        pages_held += int'(value[23:16]);
      end
      if (objects[2] && pages_held != pages_in_use)
        fail($sformatf("contexts hold %0d pages, the pool counts %0d", pages_held, pages_in_use));
      apb.read(16'(registers.get("PAGES_IN_USE")), pages_register);
      if (objects[2] && int'(pages_register) != pages_in_use)
        fail($sformatf("PAGES_IN_USE %0d, readout %0d", pages_register, pages_in_use));

      // Check that every buffer has one live owner
      if (objects[3]) read_object(OBJECT_BUFFERS, 0, value);
      else value = '0;
      for (int buffer = 0; buffer < 16; buffer++) begin
        int owner;
        if (!value[8*buffer]) continue;
        owner = int'(value[8*buffer+1+:5]);
        if (!context_live[owner])
          fail($sformatf("LLR buffer %0d owned by context %0d, not in use", buffer, owner));
        if (llr_owner[owner]) fail($sformatf("context %0d owns two LLR buffers", owner));
        llr_owner[owner] = 1;
      end
      for (int buffer = 0; buffer < 8; buffer++) begin
        int owner;
        if (!value[128+8*buffer]) continue;
        owner = int'(value[128+8*buffer+1+:5]);
        if (!context_live[owner])
          fail($sformatf("payload buffer %0d owned by context %0d, not in use", buffer, owner));
        if (payload_owner[owner]) fail($sformatf("context %0d owns two payload buffers", owner));
        payload_owner[owner] = 1;
      end

      // Check the decoder queue and engines
      if (objects[4]) begin
        read_object(OBJECT_QUEUE, 0, value);
        waiting = 0;
        for (int job = 0; job < 16; job++) begin
          if (!value[8+8*job+7]) continue;
          waiting++;
          if (!context_live[value[8+8*job+:6]])
            fail($sformatf("queued job %0d for context %0d, not in use", job, value[8+8*job+:6]));
        end
        if (waiting != int'(value[4:0]))
          fail($sformatf("queue counts %0d jobs and shows %0d", value[4:0], waiting));
      end
      for (int engine = 0; engine < 2 && objects[5]; engine++) begin
        read_object(OBJECT_ENGINE, engine, value);
        if (value[0] && !context_live[value[5:1]])
          fail($sformatf("engine %0d busy on context %0d, not in use", engine, value[5:1]));
      end
      $display("[%0d] debug: state readout checked (objects %b), %0d pages in use", dvif.cycle,
               6'(objects), pages_register);
    endtask

    // Compare one carrier's rate state with the accepted rate changes at its stream time
    function void check_carrier(int carrier, object_t value, bit [31:0] fetched);
      u64_t stream_time;
      int   rate_before;
      int   rate_after;
      int   pending_before;
      int   pending_after;
      bit   close;
      stream_time = value[127:64];

      // Samples of a disabled carrier are dropped and leave its stream time alone
      rate_before = 0;
      foreach (rate_changes[number]) begin
        if (rate_changes[number].carrier == carrier && rate_changes[number].index < int'(fetched) &&
            rate_changes[number].effective <= last_tick[carrier])
          rate_before = rate_changes[number].rate;
      end
      if (rate_before != 0 && stream_time != last_tick[carrier])
        fail($sformatf(
             "carrier %0d stream time %h, its last accepted sample is at %h",
             carrier,
             stream_time,
             last_tick[carrier]
             ));

      // Take the state just before and after the stream time where a change lies near it
      rate_before = 0;
      rate_after = 0;
      pending_before = 0;
      pending_after = 0;
      close = 0;
      foreach (rate_changes[number]) begin
        rate_change_t change;
        change = rate_changes[number];
        if (change.carrier != carrier || change.index >= int'(fetched)) continue;
        if (change.effective + RATE_MARGIN <= stream_time) begin
          rate_before = change.rate;
          rate_after  = change.rate;
        end else if (change.effective > stream_time + RATE_MARGIN) begin
          pending_before++;
          pending_after++;
        end else begin
          close = 1;
          pending_before++;
          rate_after = change.rate;
        end
      end
      if (!check_rates(
              value, rate_after, pending_after
          ) && !(close && check_rates(
              value, rate_before, pending_before
          )))
        fail($sformatf(
             "carrier %0d reads rate state %h at stream time %h, expected rate %0d and %0d pending",
             carrier,
             value[9:0],
             stream_time,
             rate_after,
             pending_after
             ));
    endfunction

    function bit check_rates(object_t value, int rate, int pending);
      bit enabled;
      enabled = rate != 0;
      if (value[0] != enabled || value[6] != enabled) return 0;
      if (enabled && (int'(value[3:1]) != rate || int'(value[9:7]) != rate)) return 0;
      return int'(value[5:4]) == (pending > RATE_CHANGE_PENDING_MAX ? RATE_CHANGE_PENDING_MAX :
                                  pending);
    endfunction

    // Check that a marker came after the reference and that a rate change takes effect far
    // enough beyond the frame start of the newest marker taken
    function void marker_lead(u64_t effective, u64_t lead);
      if (anchor_cycle == NEVER)
        fail($sformatf("no marker taken after the reference pulse by tick %h", dvif.sample_count));
      $display(
          "[%0d] debug: newest marker at %h, rate change from %h, %0d ticks later (over %0d needed)",
          dvif.cycle, samples.newest_marker, effective,
          longint'(effective - samples.newest_marker), lead);
      if (effective <= samples.newest_marker + lead)
        fail($sformatf(
             "rate change from %h lies within %0d ticks of the newest marker at %h",
             effective,
             lead,
             samples.newest_marker
             ));
    endfunction

    // Check that the burst a monitor names holds a live context
    function void check_trigger(int index, bit unpublished);
      if (!unpublished && published.exists(index)) begin
        $display("debug: triggering burst %0d already reported", index);
        return;
      end
      if (!live.exists(index))
        fail($sformatf("the triggering burst (descriptor %0d) has no live context", index));
      if (unpublished && published.exists(index))
        fail($sformatf("the triggering burst (descriptor %0d) was reported before the stop", index
             ));
      $display("debug: triggering burst %0d in context %0d", index, live[index]);
    endfunction

    // First-cycle access after a reset, then every debug register at its reset value
    task automatic first_access_after_reset();
      bit [31:0] value;
      apb.read(reg_address("DBG_GATE_STOPPED"), value, 1'b1);
      if (value != 0) fail($sformatf("DBG_GATE_STOPPED[0] reads %h in the first cycle", value));
      apb.play({case_dir, "/debug_reset.txt"});
      $display("[%0d] debug: registers at reset values after reset", dvif.cycle);
    endtask

    function void final_check();
      if (loaded && pending_fallbacks != 0)
        $display(
            "debug: %0d pending stops ended by setting every gate to element", pending_fallbacks
        );
      if (loaded && !finished)
        fail($sformatf(
             "debug program stopped at step %0d: %s",
             next_line + 1,
             next_line < lines.size() ? lines[next_line] : ""
             ));
    endfunction
  endclass

endpackage
