// Top-level testbench classes

package pbd_tb_pkg;

  typedef longint unsigned u64_t;
  typedef bit [127:0] word_t;

  // Stops and steps that the timeline saw while a chunk holding a UW alone was in progress
  int uw_chunk_stops = 0;

  function automatic void fail(string message);
    $display("ERROR: %s", message);
    $fatal(1);
  endfunction

  // Key-value files written by the model
  class KeyValues;
    u64_t values[string];

    function void load(string path);
      int handle;
      string line;
      string key;
      u64_t value;
      handle = $fopen(path, "r");
      if (handle == 0) fail({"cannot open ", path});
      while ($fgets(
          line, handle
      ) > 0) begin
        if (line.len() < 2) continue;
        if ($sscanf(line, "%s %h", key, value) != 2) fail({"cannot parse ", path, ": ", line});
        values[key] = value;
      end
      $fclose(handle);
    endfunction

    function u64_t get(string key);
      if (!values.exists(key)) fail({"missing key ", key});
      return values[key];
    endfunction
  endclass

  // One transfer of a back-to-back run
  typedef struct {
    bit write;
    bit [15:0] address;
    bit [31:0] data;
    bit [31:0] expected;
    bit [31:0] mask;
    bit error;
  } apb_transfer_t;

  // APB4 requester
  class ApbDriver;
    virtual pbd_tb_apb_if vif;
    semaphore lock;
    int unsigned accesses;
    int unsigned chained;
    bit abandoned;
    int wait_states;
    int debug_wait_states;
    bit [15:0] debug_low;
    bit [15:0] debug_high;

    function new(virtual pbd_tb_apb_if vif);
      this.vif = vif;
      lock = new(1);
    endfunction

    function void idle();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
    endfunction

    // Take the wait states of each address range from the case
    function void set_timing(KeyValues values);
      wait_states = int'(values.get("apb_wait_states"));
      debug_wait_states = int'(values.get("apb_debug_wait_states"));
      debug_low = 16'(values.get("apb_debug_low"));
      debug_high = 16'(values.get("apb_debug_high"));
    endfunction

    function int waits_for(bit [15:0] address);
      return (address >= debug_low && address <= debug_high) ? debug_wait_states : wait_states;
    endfunction

    // Drive one setup and access phase at a clock edge and check pready cycle by cycle
    task transfer(input bit write, input bit [15:0] address, input bit [31:0] wdata,
                  output bit [31:0] rdata, output bit slverr);
      int waits;
      int expected;
      expected = waits_for(address);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= address;
      vif.pwdata <= write ? wdata : 32'h0;
      vif.pstrb <= write ? 4'hf : 4'h0;
      vif.pprot <= 3'b000;
      abandoned = 0;
      @(posedge vif.clk);

      // A setup phase sampled in reset is never captured
      if (!vif.rst_n) begin
        $display("APB %0s %h abandoned by reset in its setup phase", write ? "write" : "read",
                 address);
        abandoned = 1;
        rdata = 32'h0;
        slverr = 1'b0;
        accesses++;
        return;
      end
      vif.penable <= 1'b1;
      waits = -1;
      do begin
        @(posedge vif.clk);
        waits++;

        // A link reset ends the transfer without a response
        if (!vif.rst_n) begin
          $display("APB %0s %h abandoned by reset in its access phase", write ? "write" : "read",
                   address);
          abandoned = 1;
          break;
        end
        if (waits > expected)
          fail($sformatf(
               "APB %s %h: pready still low after %0d wait states, expected %0d",
               write ? "write" : "read",
               address,
               waits,
               expected
               ));
      end while (!vif.pready);
      if (!abandoned && waits != expected)
        fail($sformatf(
             "APB %s %h took %0d wait states, expected %0d",
             write ? "write" : "read",
             address,
             waits,
             expected
             ));
      rdata  = abandoned ? 32'h0 : vif.prdata;
      slverr = abandoned ? 1'b0 : vif.pslverr;
      if (!abandoned && write && rdata != 0)
        fail($sformatf("APB write %h completes with prdata %h", address, rdata));
      accesses++;
    endtask

    // Run one transfer; with aligned set the caller is already at a clock edge, which may be
    // the last edge of a reset, so that the setup phase is the first cycle after it
    task access (input bit write, input bit [15:0] address, input bit [31:0] wdata,
                 output bit [31:0] rdata, output bit slverr, input bit aligned = 0);
      lock.get();
      if (!aligned) @(posedge vif.clk);

      // Start nothing while the link is held in reset
      if (!aligned && !vif.rst_n) begin
        abandoned = 1;
        rdata = 32'h0;
        slverr = 1'b0;
      end else transfer(write, address, wdata, rdata, slverr);
      idle();
      lock.put();
    endtask

    // Run transfers with each setup phase in the cycle after the last completing cycle
    task chain(apb_transfer_t transfers[$]);
      bit [31:0] rdata;
      bit slverr;
      lock.get();
      @(posedge vif.clk);
      abandoned = !vif.rst_n;
      if (!abandoned)
        foreach (transfers[number]) begin
          apb_transfer_t item;
          item = transfers[number];
          transfer(item.write, item.address, item.data, rdata, slverr);
          if (abandoned) break;
          chained++;
          if (slverr != item.error)
            fail($sformatf(
                 "APB %s %h in a back-to-back run: pslverr %0d, expected %0d",
                 item.write ? "write" : "read",
                 item.address,
                 slverr,
                 item.error
                 ));
          if (!item.write && item.error && rdata != 0)
            fail($sformatf("APB read of unmapped %h returns %h", item.address, rdata));
          if (!item.write && (rdata & item.mask) != (item.expected & item.mask))
            fail($sformatf(
                 "APB read %h in a back-to-back run gives %h, expected %h under mask %h",
                 item.address,
                 rdata,
                 item.expected,
                 item.mask
                 ));
        end
      idle();
      lock.put();
    endtask

    // Run a write and then reads back to back, with a gap after the write where the map needs one
    task chain_read(apb_transfer_t transfers[$], u64_t gap, output bit [31:0] words[10]);
      bit [31:0] rdata;
      bit slverr;
      lock.get();
      @(posedge vif.clk);
      abandoned = !vif.rst_n;
      if (!abandoned)
        foreach (transfers[number]) begin
          transfer(transfers[number].write, transfers[number].address, transfers[number].data,
                   rdata, slverr);
          if (abandoned) break;
          chained++;
          if (slverr)
            fail($sformatf(
                 "APB access %h in a readout answered with pslverr", transfers[number].address));
          if (number > 0 && number <= 10) words[number-1] = rdata;
          if (number == 0 && gap != 0) begin
            idle();
            repeat (gap + 1) @(posedge vif.clk);
          end
        end
      idle();
      lock.put();
    endtask

    task write(bit [15:0] address, bit [31:0] data, bit aligned = 0);
      bit [31:0] unused;
      bit slverr;
      access (1'b1, address, data, unused, slverr, aligned);
      if (slverr) fail($sformatf("APB write %h = %h answered with pslverr", address, data));
    endtask

    task read(bit [15:0] address, output bit [31:0] data, input bit aligned = 0);
      bit slverr;
      access (1'b0, address, 32'h0, data, slverr, aligned);
      if (slverr) fail($sformatf("APB read %h answered with pslverr", address));
    endtask

    // Play a register program: W addr data, R addr value mask
    task play(string path);
      int handle;
      string line;
      string operation;
      bit [31:0] address;
      bit [31:0] value;
      bit [31:0] mask;
      bit [31:0] data;
      int count;
      handle = $fopen(path, "r");
      if (handle == 0) fail({"cannot open ", path});
      while ($fgets(
          line, handle
      ) > 0) begin
        if (line.len() < 2) continue;
        void'($sscanf(line, "%s", operation));
        if (operation == "W") count = $sscanf(line, "W %h %h", address, value);
        else if (operation == "E") count = $sscanf(line, "E %h", address);
        else count = $sscanf(line, "R %h %h %h", address, value, mask);
        if (operation == "W" && count == 2) write(address[15:0], value);
        else if (operation == "E" && count == 1) begin
          bit slverr;
          access (1'b0, address[15:0], 32'h0, data, slverr);
          if (!slverr || data != 0)
            fail($sformatf(
                 "read of undefined address %h gave pslverr %0d data %h", address, slverr, data));
        end else if (operation == "R" && count == 3) begin
          read(address[15:0], data);
          if ((data & mask) != (value & mask))
            fail($sformatf(
                 "register %h reads %h, expected %h under mask %h", address, data, value, mask));
        end else fail({"cannot parse ", path, ": ", line});
      end
      $fclose(handle);
    endtask
  endclass

  // AXI4 memory slave holding both rings
  class AxiMemory;
    virtual pbd_tb_axi_if vif;
    word_t memory[u64_t];
    u64_t write_cycle[u64_t];
    u64_t response_cycle[u64_t];
    int read_latency;
    int write_latency;
    int ready_max;
    u64_t error_base;
    u64_t error_limit;
    u64_t read_low;
    u64_t read_high;
    u64_t write_low;
    u64_t write_high;
    u64_t cycle;
    int unsigned read_bursts;
    int unsigned write_bursts;
    u64_t read_hold_address;
    int read_hold_cycles;
    int write_hold_index;
    int write_hold_cycles;

    typedef struct {
      bit [3:0]  id;
      bit [63:0] address;
      bit [7:0]  length;
      bit [2:0]  size;
      bit [1:0]  burst;
      u64_t      due;
    } request_t;

    typedef struct {
      word_t     data;
      bit [15:0] strobe;
      bit        last;
    } beat_t;

    typedef struct {
      bit [3:0] id;
      bit [1:0] response;
      bit [63:0] first;
      bit [63:0] last;
      u64_t due;
    } response_t;

    request_t write_requests[$];
    beat_t write_beats[$];
    response_t responses[$];
    request_t read_requests[$];
    int read_beat;
    int read_gap;

    function new(virtual pbd_tb_axi_if vif, int read_latency, int write_latency, int ready_max);
      this.vif = vif;
      this.read_latency = read_latency;
      this.write_latency = write_latency;
      this.ready_max = ready_max;
      error_base = 64'hffff_ffff_ffff_ffff;
      error_limit = 0;
      read_low = 0;
      read_high = 64'hffff_ffff_ffff_ffff;
      write_low = 0;
      write_high = 64'hffff_ffff_ffff_ffff;
      read_hold_cycles = 0;
      write_hold_cycles = 0;
      reset();
    endfunction

    // Drop every transaction in flight, as a link reset does
    function void reset();
      write_requests.delete();
      write_beats.delete();
      responses.delete();
      read_requests.delete();
      read_beat = 0;
      read_gap  = 0;
      vif.awready <= 1'b0;
      vif.wready <= 1'b0;
      vif.bvalid <= 1'b0;
      vif.bid <= '0;
      vif.bresp <= '0;
      vif.arready <= 1'b0;
      vif.rvalid <= 1'b0;
      vif.rid <= '0;
      vif.rdata <= '0;
      vif.rresp <= '0;
      vif.rlast <= 1'b0;
    endfunction

    function bit covers(request_t request, u64_t address);
      return address >= request.address && address <= beat_address(request, request.length);
    endfunction

    // A read burst with some but not all of its beats delivered
    function bit read_partial();
      return read_requests.size() > 0 && read_beat > 0;
    endfunction

    // A write with its address or data accepted and no response taken yet
    function bit write_open();
      return write_requests.size() > 0 || write_beats.size() > 0 || responses.size() > 0;
    endfunction

    function bit ready_now();
      return ready_max == 0 || $urandom_range(ready_max, 0) == 0;
    endfunction

    function word_t peek(u64_t address);
      u64_t key = address >> 4;
      return memory.exists(key) ? memory[key] : '0;
    endfunction

    function void poke(u64_t address, word_t data);
      memory[address>>4] = data;
    endfunction

    function bit in_error_range(u64_t address);
      return address >= error_base && address < error_limit;
    endfunction

    function u64_t beat_address(request_t request, int beat);
      if (request.burst == 2'b00) return request.address;
      return request.address + 64'(beat) * 16;
    endfunction

    function void check_request(request_t request, string channel);
      u64_t last;
      if (request.size != 3'd4)
        fail($sformatf("AXI %s size %0d, the bus is 16 bytes", channel, request.size));
      if (request.burst != 2'b01) fail($sformatf("AXI %s burst type %0d", channel, request.burst));
      if (request.address[3:0] != 0)
        fail($sformatf("AXI %s unaligned %h", channel, request.address));
      last = request.address + (u64_t'(request.length) + 1) * 16 - 1;
      if ((last >> 12) != (request.address >> 12))
        fail($sformatf("AXI %s burst at %h crosses 4 KB", channel, request.address));
      if (channel == "read" && (request.address < read_low || last >= read_high))
        fail($sformatf("AXI read at %h outside the descriptor ring", request.address));
      if (channel == "write" && (request.address < write_low || last >= write_high))
        fail($sformatf("AXI write at %h outside the report ring", request.address));
    endfunction

    // Apply a complete write burst
    function void commit_write();
      request_t request;
      response_t response;
      bit error;
      bit held;
      request = write_requests.pop_front();
      error = 0;
      held = 0;
      for (int beat = 0; beat <= request.length; beat++) begin
        beat_t data;
        u64_t  address;
        word_t merged;
        data = write_beats.pop_front();
        address = beat_address(request, beat);

        // Find the held report by the descriptor index in its first word
        if (address[4:0] == 0 && write_hold_cycles > 0 && data.data[95:64] == write_hold_index)
          held = 1;
        if (data.last != (beat == request.length))
          fail($sformatf("AXI wlast on beat %0d of a %0d-beat burst", beat, request.length + 1));
        if (in_error_range(address)) begin
          error = 1;
          continue;
        end
        merged = peek(address);
        for (int lane = 0; lane < 16; lane++)
        if (data.strobe[lane]) merged[8*lane+:8] = data.data[8*lane+:8];
        poke(address, merged);
        write_cycle[address>>4] = cycle;
      end
      response.id = request.id;
      response.response = error ? 2'b10 : 2'b00;
      response.first = request.address;
      response.last = beat_address(request, request.length);
      response.due = cycle + write_latency;
      if (held) begin
        response.due = cycle + write_hold_cycles;
        $display("[%0d] memory: write response of the report of descriptor %0d held %0d cycles",
                 cycle, write_hold_index, write_hold_cycles);
      end
      responses.push_back(response);
      write_bursts++;
    endfunction

    // Advance every channel by one clock edge
    function void step(bit in_reset);
      request_t request;
      if (in_reset) begin
        reset();
        return;
      end

      // Accept write addresses and data
      if (vif.awvalid && vif.awready) begin
        request.id = vif.awid;
        request.address = vif.awaddr;
        request.length = vif.awlen;
        request.size = vif.awsize;
        request.burst = vif.awburst;
        request.due = cycle;
        check_request(request, "write");
        write_requests.push_back(request);
      end
      if (vif.wvalid && vif.wready) begin
        beat_t beat;
        beat.data   = vif.wdata;
        beat.strobe = vif.wstrb;
        beat.last   = vif.wlast;
        write_beats.push_back(beat);
      end
      while (write_requests.size() > 0 && write_beats.size() > write_requests[0].length)
      commit_write();
      vif.awready <= ready_now();
      vif.wready  <= ready_now();

      // Return write responses in order
      if (vif.bvalid && vif.bready) begin
        response_t done;
        done = responses.pop_front();
        for (u64_t address = done.first; address <= done.last; address += 16)
        response_cycle[address>>4] = cycle;
      end
      if (responses.size() > 0 && responses[0].due <= cycle && ready_now()) begin
        vif.bvalid <= 1'b1;
        vif.bid <= responses[0].id;
        vif.bresp <= responses[0].response;
      end else if (!(vif.bvalid && !vif.bready)) begin
        vif.bvalid <= 1'b0;
      end

      // Accept read addresses
      if (vif.arvalid && vif.arready) begin
        request.id = vif.arid;
        request.address = vif.araddr;
        request.length = vif.arlen;
        request.size = vif.arsize;
        request.burst = vif.arburst;
        request.due = cycle + read_latency;
        check_request(request, "read");
        read_requests.push_back(request);
        read_bursts++;
      end
      vif.arready <= ready_now();

      // Return read data in order with random gaps
      if (vif.rvalid && !vif.rready) return;
      if (vif.rvalid && vif.rready) begin
        if (read_beat == read_requests[0].length) begin
          void'(read_requests.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;

          // Hold the rest of the burst that holds the slow slot
          if (read_beat == 1 && read_hold_cycles > 0 && covers(
                  read_requests[0], read_hold_address
              )) begin
            read_requests[0].due = cycle + read_hold_cycles;
            $display("[%0d] memory: read burst at %h held %0d cycles after its first beat", cycle,
                     read_requests[0].address, read_hold_cycles);
          end
        end
      end
      if (read_requests.size() > 0 && read_requests[0].due <= cycle && ready_now()) begin
        u64_t address;
        address = beat_address(read_requests[0], read_beat);
        vif.rvalid <= 1'b1;
        vif.rid <= read_requests[0].id;
        vif.rdata <= peek(address);
        vif.rresp <= in_error_range(address) ? 2'b10 : 2'b00;
        vif.rlast <= read_beat == read_requests[0].length;
      end else begin
        vif.rvalid <= 1'b0;
        vif.rlast  <= 1'b0;
      end
    endfunction
  endclass

  // Channelizer: plays the sample file, one sample a cycle at most
  class SampleDriver;
    virtual pbd_tb_sample_if vif;
    int handle;
    u64_t channel_delay;
    bit have_next;
    bit presenting;
    u64_t next_tick;
    int next_carrier;
    bit [16:0] next_user;
    bit [23:0] next_data;
    u64_t accepted;
    u64_t stall_cycles;
    u64_t max_lag;
    u64_t watched[u64_t];
    u64_t accept_cycle[u64_t];
    bit finished;
    u64_t newest_marker;
    u64_t gap_cycles;
    string restart_path;
    u64_t restart_tick;
    bit restart_armed;
    bit restarted;
    bit awaiting_restart;
    u64_t restart_gap;

    function new(virtual pbd_tb_sample_if vif);
      this.vif = vif;
      handle   = 0;
      finished = 1;
      reset();
    endfunction

    function void open(string path, u64_t channel_delay);
      if (handle != 0) $fclose(handle);
      handle = $fopen(path, "r");
      if (handle == 0) fail({"cannot open ", path});
      this.channel_delay = channel_delay;
      finished = 0;
      have_next = 0;
      presenting = 0;
      accepted = 0;
      newest_marker = 0;
      gap_cycles = 0;
      restart_armed = 0;
      restarted = 0;
      awaiting_restart = 0;
      restart_gap = 0;
      watched.delete();
      accept_cycle.delete();
      read_next();
    endfunction

    // Drop what is left of the stream at a tick and play another file from there, as a
    // channelizer that restarts with a new frame numbering. Counts run on.
    function void restart_at(string path, u64_t tick);
      restart_path = path;
      restart_tick = tick;
      restart_armed = 1;
      restarted = 0;
      restart_gap = 0;
    endfunction

    function void close();
      if (handle != 0) $fclose(handle);
      handle = 0;
      finished = 1;
      have_next = 0;
      restart_armed = 0;
    endfunction

    function void reset();
      presenting = 0;
      vif.tvalid <= 1'b0;
      vif.tdata <= '0;
      vif.tid <= '0;
      vif.tuser <= '0;
    endfunction

    static function u64_t key(int carrier, u64_t tick);
      return (tick << 3) | u64_t'(carrier);
    endfunction

    function void watch(int carrier, u64_t tick);
      watched[key(carrier, tick)] = 1;
    endfunction

    function void read_next();
      string line;
      int carrier;
      have_next = 0;
      if (handle == 0) return;
      if ($fgets(line, handle) <= 0) begin
        finished = 1;
        return;
      end
      if ($sscanf(line, "%h %d %h %h", next_tick, next_carrier, next_user, next_data) != 4)
        fail({"cannot parse sample line ", line});
      have_next = 1;
    endfunction

    // One clock edge: retire an accepted sample, then offer the next one when due
    function void step(u64_t cycle, u64_t sample_count, bit in_reset);
      if (in_reset) begin
        reset();
        return;
      end
      if (presenting && vif.tvalid && vif.tready) begin
        u64_t sample_key;
        sample_key = key(next_carrier, next_tick);
        if (watched.exists(sample_key)) accept_cycle[sample_key] = cycle;
        if (sample_count - next_tick > max_lag) max_lag = sample_count - next_tick;
        if (next_user[0]) newest_marker = next_tick;
        accepted++;
        presenting = 0;
        read_next();
      end else if (presenting) stall_cycles++;

      // Switch files once the last offered beat of the old stream has been taken
      if (restart_armed && !presenting && sample_count >= restart_tick) begin
        if (handle != 0) $fclose(handle);
        handle = $fopen(restart_path, "r");
        if (handle == 0) fail({"cannot open ", restart_path});
        restart_armed = 0;
        restarted = 1;
        awaiting_restart = 1;
        finished = 0;
        read_next();
      end
      if (!presenting && have_next && sample_count >= next_tick + channel_delay) begin
        presenting = 1;
        awaiting_restart = 0;
        vif.tvalid <= 1'b1;
        vif.tdata <= next_data;
        vif.tid <= 3'(next_carrier);
        vif.tuser <= next_user;
      end else if (!presenting) begin
        vif.tvalid <= 1'b0;
      end

      // Count the cycles without a sample once the stream has started, apart from a restart's
      if (!presenting && have_next && accepted != 0) begin
        if (awaiting_restart) restart_gap++;
        else gap_cycles++;
      end
    endfunction

    function bit done();
      return finished && !presenting;
    endfunction

    // Whether every sample before a tick has been taken
    function bit passed(u64_t tick);
      return done() || (have_next && next_tick >= tick);
    endfunction

    // Ticks by which the offered sample lags the counter, zero when none is offered
    function u64_t lag(u64_t sample_count);
      return presenting ? sample_count - next_tick : 0;
    endfunction
  endclass

  typedef struct {
    int carrier;
    int unsigned tag;
    int unsigned sequence_number;
    byte unsigned data[$];
    u64_t cycle;
  } packet_t;

  // Payload stream receiver with random back-pressure
  class PayloadSink;
    virtual pbd_tb_payload_if vif;
    int backpressure;
    mailbox #(packet_t) packets;
    packet_t current;
    bit open;
    int unsigned started;
    int beats;
    bit held;
    u64_t held_until;
    u64_t now;
    int hold_packet;
    int hold_beats;
    int hold_cycles;
    u64_t hold_start[$];
    u64_t hold_end[$];

    function new(virtual pbd_tb_payload_if vif, int backpressure);
      this.vif = vif;
      this.backpressure = backpressure;
      packets = new();
      hold_packet = 0;
      reset();
    endfunction

    function void reset();
      open  = 0;
      beats = 0;
      current.data.delete();
      vif.tready <= 1'b0;

      // A reset ends a hold
      if (held) begin
        held = 0;
        hold_end.push_back(now + 1);
      end
    endfunction

    // Start a new part: no packet seen, no hold recorded
    function void restart(KeyValues values);
      hold_packet = int'(values.get("payload_hold_packet"));
      hold_beats = int'(values.get("payload_hold_beats"));
      hold_cycles = int'(values.get("payload_hold_cycles"));
      started = 0;
      held = 0;
      hold_start.delete();
      hold_end.delete();
    endfunction

    // Hold tready low from the next cycle on, until release or the hold time ends
    function void hold(u64_t cycle, u64_t end_cycle);
      held = 1;
      held_until = end_cycle;
      hold_start.push_back(cycle + 1);
      vif.tready <= 1'b0;
    endfunction

    function void release_hold(u64_t cycle);
      if (!held) return;
      held = 0;
      hold_end.push_back(cycle + 1);
    endfunction

    // Cycles after first and up to last in which tready was held low
    function u64_t held_between(u64_t first, u64_t last);
      u64_t total;
      total = 0;
      foreach (hold_start[index]) begin
        u64_t low;
        u64_t high;
        low  = hold_start[index] > first + 1 ? hold_start[index] : first + 1;
        high = index < hold_end.size() ? hold_end[index] - 1 : last;
        if (high > last) high = last;
        if (high >= low) total += high - low + 1;
      end
      return total;
    endfunction

    function void step(u64_t cycle, bit in_reset);
      now = cycle;
      if (in_reset) begin
        reset();
        return;
      end
      if (held && held_until != 0 && cycle >= held_until) release_hold(cycle);
      if (vif.tvalid && vif.tready) begin
        int bytes;
        beats++;
        if (!open) begin
          started++;
          current.carrier = vif.tid;
          current.tag = vif.tuser[15:0];
          current.sequence_number = vif.tuser[31:16];
          current.data.delete();
          open = 1;
        end else if (current.carrier != vif.tid || current.tag != vif.tuser[15:0] ||
                     current.sequence_number != vif.tuser[31:16])
          fail("payload tid or tuser changed inside a packet");
        bytes = 0;
        for (int lane = 0; lane < 8; lane++) if (vif.tkeep[lane]) bytes = lane + 1;
        if (vif.tkeep != 8'((16'h1 << bytes) - 1))
          fail($sformatf("tkeep %b not contiguous", vif.tkeep));
        if (!vif.tlast && vif.tkeep != 8'hff) fail("partial tkeep before tlast");
        for (int lane = 0; lane < bytes; lane++) current.data.push_back(vif.tdata[8*lane+:8]);
        if (vif.tlast) begin
          current.cycle = cycle;
          void'(packets.try_put(current));
          open  = 0;
          beats = 0;
        end
      end

      // Hold the chosen packet in the middle
      if (!held && open && int'(started) == hold_packet && beats == hold_beats && hold_cycles > 0)
      begin
        $display("[%0d] payload sink: tready held %0d cycles after beat %0d of packet %0d", cycle,
                 hold_cycles, beats, started);
        hold(cycle, cycle + u64_t'(hold_cycles));
        hold_packet = 0;
      end
      if (held) vif.tready <= 1'b0;
      else vif.tready <= backpressure == 0 || $urandom_range(99, 0) >= backpressure;
    endfunction
  endclass

  typedef struct {
    int index;
    int kind;
    int unsigned status_mask;
    int carrier;
    int unsigned tag;
    int sequence_number;
    int payload_bytes;
    bit measured;
    int esn0_low;
    int esn0_high;
    int esn0_unconverged_low;
    int esn0_unconverged_high;
    longint frequency_low;
    longint frequency_high;
    int timing_low;
    int timing_high;
    u64_t last_symbol_tick;
    u64_t end_tick;
    int latency_limit;
    int iterations;
    bit zeroed;
    bit seen;
  } expected_report_t;

  typedef struct {
    int carrier;
    int unsigned tag;
    int unsigned sequence_number;
    bit optional;
    byte unsigned data[$];
  } expected_payload_t;

  // Count the words of a line separated by blanks
  function automatic int words(string line);
    int count;
    bit in_word;
    count   = 0;
    in_word = 0;
    for (int index = 0; index < line.len(); index++) begin
      bit blank;
      blank = line[index] == " " || line[index] == "\t" || line[index] == "\n";
      if (!blank && !in_word) count++;
      in_word = !blank;
    end
    return count;
  endfunction

  // Checks reports and payloads against the model
  class Scoreboard;
    expected_report_t reports[int];
    expected_payload_t payloads[8][$];
    int burst_order[8][$];
    int rejection_order[$];
    int received_reports;
    int received_payloads;
    int mandatory_payloads;
    u64_t latency_max;
    u64_t latency_sum;
    int latency_count;
    int unsigned latency_field_max;
    int errors;
    bit statistics;
    u64_t counter_start;
    int missed;
    int false_detections;
    int bound_misses;
    int iterations_expected;
    int accuracy_limit;
    int esn0_truth[int];
    int esn0_errors[int][$];
    PayloadSink sink;

    // Reports and payloads by carrier and tag, and the unstopped run to compare them with
    bit keeping;
    bit [255:0] kept_reports[int unsigned];
    packet_t kept_payloads[int unsigned];
    Scoreboard unstopped;
    int compared_reports;
    int compared_payloads;

    function void load(string path);
      int handle;
      string line;
      string kind;
      expected_report_t report;
      expected_payload_t payload;
      reports.delete();
      foreach (payloads[carrier]) begin
        payloads[carrier].delete();
        burst_order[carrier].delete();
      end
      rejection_order.delete();
      esn0_truth.delete();
      esn0_errors.delete();
      received_reports = 0;
      received_payloads = 0;
      mandatory_payloads = 0;
      handle = $fopen(path, "r");
      if (handle == 0) fail({"cannot open ", path});
      while ($fgets(
          line, handle
      ) > 0) begin
        if (line.len() < 2) continue;
        void'($sscanf(line, "%s", kind));
        if (kind == "R") begin
          int fields;
          report = '{default: 0};
          fields = $sscanf(
              line,
              "R %d %d %h %d %d %d %d %d",
              report.index,
              report.kind,
              report.status_mask,
              report.carrier,
              report.tag,
              report.sequence_number,
              report.payload_bytes,
              report.measured
          );

          // An unmeasured report may add a flag that its bytes 12 to 27 must be zero
          if (fields == 8 && !report.measured && words(line) == 10) report.zeroed = 1;
          if (fields == 8 && report.measured) begin
            fields = $sscanf(
                line,
                "R %d %d %h %d %d %d %d %d %d %d %d %d %d %d %h %h %d %d %d %d",
                report.index,
                report.kind,
                report.status_mask,
                report.carrier,
                report.tag,
                report.sequence_number,
                report.payload_bytes,
                report.measured,
                report.esn0_low,
                report.esn0_high,
                report.frequency_low,
                report.frequency_high,
                report.timing_low,
                report.timing_high,
                report.last_symbol_tick,
                report.end_tick,
                report.latency_limit,
                report.iterations,
                report.esn0_unconverged_low,
                report.esn0_unconverged_high
            );
          end
          if (fields != (report.measured ? 20 : 8)) fail({"cannot parse expectation ", line});
          reports[report.index] = report;
          if (report.sequence_number >= 0) burst_order[report.carrier].push_back(report.index);
          else rejection_order.push_back(report.index);
        end else if (kind == "E") begin
          int index;
          int truth;
          if ($sscanf(line, "E %d %d", index, truth) != 2)
            fail({"cannot parse expectation ", line});
          esn0_truth[index] = truth;
        end else if (kind == "P") begin
          string hex;
          int count;
          int optional;
          if ($sscanf(
                  line,
                  "P %d %d %d %d %d %s",
                  payload.carrier,
                  payload.tag,
                  payload.sequence_number,
                  optional,
                  count,
                  hex
              ) != 6)
            fail({"cannot parse expectation ", line});
          payload.optional = optional[0];
          payload.data.delete();
          for (int index = 0; index < count; index++) begin
            bit [7:0] value;
            void'($sscanf(hex.substr(2 * index, 2 * index + 1), "%h", value));
            payload.data.push_back(value);
          end
          if (!payload.optional) mandatory_payloads++;
          payloads[payload.carrier].push_back(payload);
        end else fail({"cannot parse expectation ", line});
      end
      $fclose(handle);
    endfunction

    function void check_field(string name, longint value, longint low, longint high,
                              expected_report_t report);
      if (statistics) begin
        $display("STAT report %0d %s %0d expected %0d", report.index, name, value,
                 (low + high) / 2);
        if (value < low || value > high) bound_misses++;
      end else if (value < low || value > high) begin
        $display("ERROR: report %0d %s %0d outside [%0d, %0d]", report.index, name, value, low,
                 high);
        errors++;
      end
    endfunction

    // Check one report from the ring; cycles give the verdict and the watched samples
    function void check_report(bit [255:0] raw, u64_t verdict_cycle, SampleDriver samples);
      int kind = raw[7:0];
      int status = raw[15:8];
      int carrier = raw[23:16];
      int iterations = raw[31:24];
      int unsigned tag = raw[47:32];
      int unsigned sequence_number = raw[63:48];
      int index = raw[95:64];
      int esn0 = $signed(raw[111:96]);
      int unsigned uw_metric = raw[127:112];
      longint frequency = $signed(raw[159:128]);
      int timing = $signed(raw[191:160]);
      int unsigned latency = raw[223:192];
      int unsigned payload_bytes = raw[239:224];
      expected_report_t expected;

      received_reports++;
      if (latency > latency_field_max) latency_field_max = latency;
      $display(
          "[%0d] report %0d type %0d status %0d carrier %0d tag %h seq %0d iter %0d esn0 %0d uw %0d freq %0d timing %0d latency %0d bytes %0d",
          verdict_cycle, index, kind, status, carrier, tag, sequence_number, iterations, esn0,
          uw_metric, frequency, timing, latency, payload_bytes);
      if (!reports.exists(index)) fail($sformatf("report for unknown descriptor %0d", index));
      expected = reports[index];
      if (expected.seen) fail($sformatf("second report for descriptor %0d", index));
      reports[index].seen = 1;
      if (kind != expected.kind || carrier != expected.carrier || tag != expected.tag)
        fail($sformatf(
             "report %0d identifies type %0d carrier %0d tag %h, expected %0d %0d %h",
             index,
             kind,
             carrier,
             tag,
             expected.kind,
             expected.carrier,
             expected.tag
             ));
      // Count acquisition outcomes in statistics runs, fail on them otherwise
      if (statistics && expected.status_mask[0] && status == 2) missed++;
      else if (statistics && expected.status_mask == 32'h4 && status <= 1) false_detections++;
      else if (status > 31 || !expected.status_mask[status])
        fail($sformatf(
             "report %0d status %0d, expected mask %b", index, status, expected.status_mask));
      if (raw[255:240] != 0) fail($sformatf("report %0d reserved bytes not zero", index));

      // Check per-carrier order of burst outcomes and the order of rejections
      if (expected.sequence_number >= 0) begin
        if (burst_order[carrier].size() == 0 || burst_order[carrier][0] != index)
          fail($sformatf("report %0d out of sequence order on carrier %0d", index, carrier));
        void'(burst_order[carrier].pop_front());
        if (sequence_number != expected.sequence_number)
          fail($sformatf(
               "report %0d sequence number %0d, expected %0d",
               index,
               sequence_number,
               expected.sequence_number
               ));
      end else begin
        if (rejection_order.size() == 0 || rejection_order[0] != index)
          fail($sformatf("rejection %0d out of descriptor order", index));
        void'(rejection_order.pop_front());
      end

      // Check decoded results against the model's bounds
      if (status <= 1) begin
        if (iterations < 1 || iterations > 10)
          fail($sformatf("report %0d iterations %0d", index, iterations));
        if (iterations_expected != 0 && iterations != iterations_expected)
          fail($sformatf(
               "report %0d iterations %0d with early stop disabled, expected %0d",
               index,
               iterations,
               iterations_expected
               ));
        if (expected.iterations != 0 && iterations != expected.iterations)
          fail($sformatf(
               "report %0d iterations %0d, expected %0d", index, iterations, expected.iterations));
        if (expected.measured) begin
          // A codeword that does not converge leaves the estimate to the UW and pilot symbols
          if (status == 0)
            check_field("Es/N0", esn0, expected.esn0_low, expected.esn0_high, expected);
          else
            check_field("Es/N0", esn0, expected.esn0_unconverged_low,
                        expected.esn0_unconverged_high, expected);
          if (status == 0 && esn0_truth.exists(index))
            esn0_errors[esn0_truth[index]].push_back(esn0 - esn0_truth[index]);
          check_field("frequency", frequency, expected.frequency_low, expected.frequency_high,
                      expected);
          check_field("timing", timing, expected.timing_low, expected.timing_high, expected);
          check_latency(expected, verdict_cycle, latency, samples);
        end
        if (uw_metric == 0) fail($sformatf("report %0d detected with UW metric 0", index));
      end else if ((status != 4 || expected.zeroed) && raw[223:96] != 0)
        fail($sformatf(
             "report %0d status %0d has measurements in bytes 12 to 27 (%h), expected zero",
             index,
             status,
             raw[223:96]
             ));
      if (status == 0 && expected.payload_bytes != 0 && payload_bytes != expected.payload_bytes)
        fail($sformatf(
             "report %0d payload bytes %0d, expected %0d",
             index,
             payload_bytes,
             expected.payload_bytes
             ));
      if (status != 0 && payload_bytes != 0)
        fail($sformatf("report %0d status %0d with payload bytes %0d", index, status, payload_bytes
             ));
      if (errors != 0) fail($sformatf("report %0d outside the model's bounds", index));
      keep_report(raw);
    endfunction

    // Keep a report by carrier and tag, and compare it with the unstopped run's
    function void keep_report(bit [255:0] raw);
      int unsigned key;
      bit [255:0] compared;
      bit [255:0] previous;
      string differences;
      if (!keeping) return;
      key = {8'(raw[23:16]), 16'(raw[47:32])};
      if (kept_reports.exists(key))
        fail($sformatf("two reports for carrier %0d tag %h", raw[23:16], raw[47:32]));
      kept_reports[key] = raw;
      if (unstopped == null) return;
      if (!unstopped.kept_reports.exists(key))
        fail($sformatf(
             "report for carrier %0d tag %h, none in the unstopped run", raw[23:16], raw[47:32]));

      // Compare every byte but the latency field
      previous = unstopped.kept_reports[key];
      compared = '1;
      compared[223:192] = '0;
      if ((raw & compared) != (previous & compared)) begin
        string names[13] = '{
            "type",
            "status",
            "carrier",
            "iterations",
            "tag",
            "sequence",
            "index",
            "esn0",
            "uw_metric",
            "frequency",
            "timing",
            "payload_bytes",
            "reserved"
        };
        int lows[13] = '{0, 8, 16, 24, 32, 48, 64, 96, 112, 128, 160, 224, 240};
        int widths[13] = '{8, 8, 8, 8, 16, 16, 32, 16, 16, 32, 32, 16, 16};
        differences = "";
        foreach (names[field]) begin
          bit [31:0] now_value;
          bit [31:0] then_value;
          now_value  = 32'((raw >> lows[field]) & ((256'h1 << widths[field]) - 1));
          then_value = 32'((previous >> lows[field]) & ((256'h1 << widths[field]) - 1));
          if (now_value != then_value)
            differences = {
              differences, $sformatf(" %s %h (unstopped %h)", names[field], now_value, then_value)
            };
        end
        fail($sformatf(
             "report for carrier %0d tag %h differs from the unstopped run:%s",
             raw[23:16],
             raw[47:32],
             differences
             ));
      end
      compared_reports++;
    endfunction

    // Keep a payload by carrier and tag, and compare it with the unstopped run's
    function void keep_payload(packet_t packet);
      int unsigned key;
      packet_t previous;
      int first_difference;
      if (!keeping) return;
      key = {8'(packet.carrier), 16'(packet.tag)};
      if (kept_payloads.exists(key))
        fail($sformatf("two payloads for carrier %0d tag %h", packet.carrier, packet.tag));
      kept_payloads[key] = packet;
      if (unstopped == null) return;
      if (!unstopped.kept_payloads.exists(key))
        fail($sformatf(
             "payload for carrier %0d tag %h, none in the unstopped run", packet.carrier, packet.tag
             ));
      previous = unstopped.kept_payloads[key];
      first_difference = -1;
      foreach (packet.data[position])
      if (first_difference < 0 && position < previous.data.size() &&
          packet.data[position] != previous.data[position])
        first_difference = position;
      if (packet.sequence_number != previous.sequence_number ||
          packet.data.size() != previous.data.size() || first_difference >= 0)
        fail($sformatf(
             "payload for carrier %0d tag %h differs from the unstopped run: seq %0d, %0d bytes, first different byte %0d, unstopped seq %0d, %0d bytes",
             packet.carrier,
             packet.tag,
             packet.sequence_number,
             packet.data.size(),
             first_difference,
             previous.sequence_number,
             previous.data.size()
             ));
      compared_payloads++;
    endfunction

    // Check that every report and payload of the unstopped run came again
    function void check_replayed();
      $display("replay: %0d of %0d reports and %0d of %0d payloads equal to the unstopped run",
               compared_reports, unstopped.kept_reports.size(), compared_payloads,
               unstopped.kept_payloads.size());
      if (compared_reports != unstopped.kept_reports.size() ||
          kept_reports.size() != unstopped.kept_reports.size())
        fail($sformatf(
             "%0d reports compared, the unstopped run wrote %0d",
             compared_reports,
             unstopped.kept_reports.size()
             ));
      if (compared_payloads != unstopped.kept_payloads.size() ||
          kept_payloads.size() != unstopped.kept_payloads.size())
        fail($sformatf(
             "%0d payloads compared, the unstopped run sent %0d",
             compared_payloads,
             unstopped.kept_payloads.size()
             ));
    endfunction

    function void check_latency(expected_report_t expected, u64_t verdict_cycle,
                                int unsigned reported, SampleDriver samples);
      u64_t symbol_key;
      u64_t stamp_cycle;
      u64_t measured;
      u64_t held;
      u64_t limit;
      symbol_key = SampleDriver::key(expected.carrier, expected.last_symbol_tick);
      if (!samples.accept_cycle.exists(symbol_key))
        fail($sformatf("report %0d before its last symbol was sent", expected.index));
      measured = verdict_cycle - samples.accept_cycle[symbol_key];

      // Allow the cycles in which the payload sink held tready low after the last symbol
      held = sink != null ? sink.held_between(samples.accept_cycle[symbol_key], verdict_cycle) : 0;
      limit = u64_t'(expected.latency_limit) + held;
      $display("  latency from last symbol %0d cycles (limit %0d, of which %0d payload held)",
               measured, limit, held);
      if (measured > limit)
        fail($sformatf(
             "report %0d verdict %0d cycles after its last symbol, limit %0d with %0d held",
             expected.index,
             measured,
             limit,
             held
             ));
      // Bound the report's own field by the time from the burst's end time, since the
      // instance counts from that stamp rather than from an input cycle. A verdict that comes
      // before the end time is expected to report zero.
      stamp_cycle = expected.end_tick - counter_start;
      if (verdict_cycle < stamp_cycle) begin
        if (reported != 0)
          fail($sformatf(
               "report %0d latency field %0d for a verdict before the end time",
               expected.index,
               reported
               ));
      end else if (u64_t'(reported) > verdict_cycle - stamp_cycle)
        fail($sformatf(
             "report %0d latency field %0d exceeds %0d cycles from the end time",
             expected.index,
             reported,
             verdict_cycle - stamp_cycle
             ));
      if (measured > latency_max) latency_max = measured;
      latency_sum += measured;
      latency_count++;
    endfunction

    function void check_packet(packet_t packet);
      expected_payload_t expected;
      received_payloads++;
      $display("[%0d] payload carrier %0d tag %h seq %0d bytes %0d", packet.cycle, packet.carrier,
               packet.tag, packet.sequence_number, packet.data.size());
      forever begin
        if (payloads[packet.carrier].size() == 0)
          fail($sformatf(
               "unexpected payload on carrier %0d seq %0d", packet.carrier, packet.sequence_number
               ));
        expected = payloads[packet.carrier][0];
        if (expected.optional && expected.sequence_number != packet.sequence_number) begin
          void'(payloads[packet.carrier].pop_front());
          continue;
        end
        break;
      end
      void'(payloads[packet.carrier].pop_front());
      if (expected.tag != packet.tag || expected.sequence_number != packet.sequence_number)
        fail($sformatf(
             "payload on carrier %0d is tag %h seq %0d, expected tag %h seq %0d",
             packet.carrier,
             packet.tag,
             packet.sequence_number,
             expected.tag,
             expected.sequence_number
             ));
      if (expected.data.size() != packet.data.size())
        fail($sformatf(
             "payload seq %0d has %0d bytes, expected %0d",
             packet.sequence_number,
             packet.data.size(),
             expected.data.size()
             ));
      foreach (expected.data[index])
      if (expected.data[index] != packet.data[index])
        fail($sformatf(
             "payload seq %0d byte %0d is %h, expected %h",
             packet.sequence_number,
             index,
             packet.data[index],
             expected.data[index]
             ));
      if (!expected.optional) mandatory_payloads--;
      keep_payload(packet);
    endfunction

    function bit complete();
      return received_reports == reports.size() && mandatory_payloads == 0;
    endfunction

    // Judge the Es/N0 reports of converged bursts at each channel Es/N0, in 1/256 dB
    function void check_accuracy();
      int sent[int];
      int missed;
      if (accuracy_limit == 0) return;
      if (esn0_truth.size() == 0)
        fail("Es/N0 accuracy asked for, but no burst gives its true Es/N0");
      foreach (esn0_truth[index]) begin
        if (!sent.exists(esn0_truth[index])) sent[esn0_truth[index]] = 0;
        sent[esn0_truth[index]]++;
      end
      missed = 0;
      foreach (sent[truth]) begin
        int errors[$];
        int magnitudes[$];
        longint sum;
        int rank;
        int p95;
        bit miss;
        string verdict;
        if (esn0_errors.exists(truth)) errors = esn0_errors[truth];
        if (errors.size() == 0) begin
          $display("Es/N0 accuracy at %.2f dB: none of %0d bursts converged", real'(truth) / 256,
                   sent[truth]);
          missed++;
          continue;
        end

        // Mean error and nearest-rank 95th percentile of the absolute error
        sum = 0;
        foreach (errors[position]) begin
          sum += errors[position];
          magnitudes.push_back(errors[position] < 0 ? -errors[position] : errors[position]);
        end
        magnitudes.sort();
        rank = (95 * errors.size() + 99) / 100;
        p95 = magnitudes[rank-1];
        miss = (sum < 0 ? -sum : sum) > longint'(accuracy_limit) * errors.size() ||
            p95 > accuracy_limit;
        verdict = "";
        if (miss) begin
          verdict = ", MISS";
          missed++;
        end
        $display(
            "Es/N0 accuracy at %.2f dB: %0d of %0d bursts converged, mean error %.3f dB, 95th percentile of |error| %.3f dB (rank %0d), limit %.3f dB%s",
            real'(truth) / 256, errors.size(), sent[truth], real'(sum) / errors.size() / 256,
            real'(p95) / 256, rank, real'(accuracy_limit) / 256, verdict);
      end
      if (missed != 0)
        fail($sformatf("Es/N0 accuracy missed at %0d of %0d points", missed, sent.size()));
    endfunction

    function void summary();
      $display("scoreboard: %0d reports, %0d payloads, latency max %0d mean %0d cycles",
               received_reports, received_payloads, latency_max,
               latency_count ? latency_sum / u64_t'(latency_count) : 0);
    endfunction
  endclass

endpackage
