// Behavioural stand-in for the instance ports

// Acknowledge every rate change and reject every burst as invalid. That is enough outcome
// to exercise the testbench without the design.
module pbd_tb_stub (
    input logic i_clk,
    input logic i_rst_n,

    input  logic        s_axis_sample_tvalid,
    output logic        s_axis_sample_tready,
    input  logic [23:0] s_axis_sample_tdata,
    input  logic [ 2:0] s_axis_sample_tid,
    input  logic [16:0] s_axis_sample_tuser,

    input logic [63:0] i_sample_count,
    input logic        i_frame_pulse,

    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [  3:0] m_axi_awid,
    output logic [ 63:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic         m_axi_awlock,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic [  3:0] m_axi_awqos,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    output logic [  3:0] m_axi_arid,
    output logic [ 63:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic         m_axi_arlock,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    output logic [  3:0] m_axi_arqos,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,
    input  logic [  3:0] m_axi_rid,
    input  logic [127:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,

    output logic        m_axis_payload_tvalid,
    input  logic        m_axis_payload_tready,
    output logic [63:0] m_axis_payload_tdata,
    output logic [ 7:0] m_axis_payload_tkeep,
    output logic        m_axis_payload_tlast,
    output logic [ 2:0] m_axis_payload_tid,
    output logic [31:0] m_axis_payload_tuser,

    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic [15:0] s_apb_paddr,
    input  logic [31:0] s_apb_pwdata,
    input  logic [ 3:0] s_apb_pstrb,
    input  logic [ 2:0] s_apb_pprot,
    output logic        s_apb_pready,
    output logic [31:0] s_apb_prdata,
    output logic        s_apb_pslverr,
    output logic        o_irq,

    input  logic i_debug_event,
    output logic o_debug_event
);
  import pbd_tb_pkg::*;

  typedef enum {
    FETCH_IDLE,
    FETCH_ADDRESS,
    FETCH_DATA,
    WRITE_ADDRESS,
    WRITE_FIRST,
    WRITE_SECOND,
    WRITE_RESPONSE,
    HALTED
  } fetch_state_e;

  KeyValues names;
  logic [31:0] registers[int];
  logic [31:0] descriptor_consumer;
  logic [31:0] report_producer;
  logic [255:0] descriptor;
  int beat;
  fetch_state_e state;
  logic read_valid;
  logic write_address_valid;
  logic write_valid;
  int apb_countdown;
  logic reset_cycle_r;
  logic apb_error;
  int wait_states;
  int debug_wait_states;
  int debug_low;
  int debug_high;
  logic [31:0] irq_status;
  logic irq_r;
  logic report_event;
  logic read_error;
  logic read_error_event;
  logic write_error;
  logic write_error_event;
  logic [31:0] status_value;
  logic reference_taken;
  logic [63:0] frame_reference;
  logic [31:0] samples_dropped;
  logic first_number_seen;
  logic [15:0] first_number;
  logic [63:0] carrier_frame_start[8];
  logic [63:0] carrier_enable_time[8];
  logic [31:0] report_count[9];

  // Debug run control stand-in: SAMPLE_IN, DESC_READ and REPORT_WRITE gates only
  KeyValues debug_names;
  bit debug_present;
  logic [7:0] stop_pipe;
  logic [7:0] continue_pipe;
  int event_latency;
  int event_out_delay;
  logic gates_closed;
  logic stopped_r;
  logic debug_stopped_event;
  logic [31:0] debug_ctrl;
  logic [31:0] debug_cause;
  logic [31:0] event_select;
  logic [31:0] step_count;
  logic [31:0] pass_count;
  logic step_armed;
  logic [31:0] monitor_ctrl[4];
  logic [31:0] monitor_match[4];
  logic [31:0] monitor_tag[4];
  logic [31:0] monitor_hits[4];
  logic [31:0] read_select;
  logic [255:0] read_data;
  logic [7:0] event_out_pipe;
  logic report_done;
  logic [7:0] report_status;
  logic [2:0] carrier_rate[8];
  logic [63:0] carrier_stamp[8];
  logic [63:0] pending_time[8][2];
  logic [2:0] pending_rate[8][2];
  logic [1:0] pending_count[8];

  // Load the register offsets that the testbench uses
  initial begin
    string root;
    string name;
    names = new();
    if (!$value$plusargs("cases=%s", root)) fail("no +cases folder given");
    if (!$value$plusargs("case=%s", name)) fail("no +case given");
    names.load({root, "/", name, "/regmap.txt"});
    begin
      KeyValues config_values;
      config_values = new();
      config_values.load({root, "/", name, "/config.txt"});
      wait_states = int'(config_values.get("apb_wait_states"));
      debug_wait_states = int'(config_values.get("apb_debug_wait_states"));
      debug_low = int'(config_values.get("apb_debug_low"));
      debug_high = int'(config_values.get("apb_debug_high"));
    end
    debug_names = new();
    begin
      int handle;
      handle = $fopen({root, "/", name, "/debug_regs.txt"}, "r");
      debug_present = handle != 0;
      if (debug_present) begin
        $fclose(handle);
        debug_names.load({root, "/", name, "/debug_regs.txt"});
      end
      event_latency   = debug_present ? int'(debug_names.get("EVENT_LATENCY")) : 4;
      event_out_delay = debug_present ? int'(debug_names.get("EVENT_OUT_DELAY")) : 1;
      if (event_latency < 2 || event_latency > 9 || event_out_delay < 1 || event_out_delay > 8)
        fail("debug timing outside what the stand-in models");
    end
  end

  // Offset of a debug register, or an address that never matches
  function automatic int debug_offset(string name, int index = 0, int stride = 4);
    return debug_present ? int'(debug_names.get(name)) + index * stride : -1;
  endfunction

  function automatic int offset(string name);
    return int'(names.get(name));
  endfunction

  // Read a register that software may not have written yet
  function automatic logic [31:0] register(string name);
    return registers.exists(offset(name)) ? registers[offset(name)] : 32'h0;
  endfunction

  function automatic logic [63:0] base(string name);
    return {register({name, "_BASE_HI"}), register({name, "_BASE_LO"})};
  endfunction

  function automatic logic [31:0] ring_mask(string name);
    return (32'h1 << register({name, "_SIZE_LOG2"})) - 1;
  endfunction

  // Mark the cycles after an edge with reset sampled low, as the port registers see them
  always_ff @(posedge i_clk) reset_cycle_r <= !i_rst_n;

  // Hold every handshake output low in those cycles, as the interface requires
  assign s_axis_sample_tready = !reset_cycle_r && !gates_closed;
  assign m_axi_arvalid = read_valid && !reset_cycle_r;
  assign m_axi_awvalid = write_address_valid && !reset_cycle_r;
  assign m_axi_wvalid = write_valid && !reset_cycle_r;
  assign s_apb_pready = !reset_cycle_r && apb_countdown == 0;
  assign s_apb_pslverr = apb_error && s_apb_pready && s_apb_psel && s_apb_penable;
  assign m_axis_payload_tvalid = 1'b0;
  assign m_axis_payload_tdata = '0;
  assign m_axis_payload_tkeep = '0;
  assign m_axis_payload_tlast = 1'b0;
  assign m_axis_payload_tid = '0;
  assign m_axis_payload_tuser = '0;
  assign o_irq = irq_r && !reset_cycle_r;
  assign o_debug_event = event_out_pipe[event_out_delay-1] && !reset_cycle_r;
  assign m_axi_awid = 4'd1;
  assign m_axi_awlen = 8'd1;
  assign m_axi_awsize = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_arid = 4'd2;
  assign m_axi_arlen = 8'd1;
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_wstrb = '1;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'h2;
  assign m_axi_awprot = 3'h0;
  assign m_axi_awqos = 4'h0;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'h2;
  assign m_axi_arprot = 3'h0;
  assign m_axi_arqos = 4'h0;
  assign m_axi_bready = !reset_cycle_r;
  assign m_axi_rready = !reset_cycle_r;

  // Collect the status bits
  always_comb begin
    status_value = {29'h0, write_error, read_error, 1'b0};
    if (state inside {FETCH_IDLE, HALTED}) status_value |= 32'(names.get("STATUS_IDLE"));
  end

  // Serve APB with the wait states of the address range, sampling in the setup phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) apb_countdown <= 0;
    else if (apb_countdown != 0) apb_countdown <= apb_countdown - 1;
    if (!i_rst_n) begin
      registers.delete();
      irq_status <= '0;
    end else begin
      irq_status <= irq_status | {27'h0, debug_stopped_event, 1'b0, write_error_event,
                                  read_error_event, report_event};
    end
    if (i_rst_n && s_apb_psel && !s_apb_penable) begin
      int address;
      address = int'(s_apb_paddr);
      apb_countdown <= (address >= debug_low && address <= debug_high) ? debug_wait_states :
          wait_states;
      apb_error <= 1'b0;
      s_apb_prdata <= 32'h0;
      if (address == offset("UNDEFINED_ADDRESS")) apb_error <= 1'b1;
      else if (debug_present && address >= 'h800 && address < 'h1000)
        s_apb_prdata <= debug_read(address);
      else if (address == offset("IRQ_STATUS")) begin
        if (s_apb_pwrite)
          irq_status <= (irq_status & ~s_apb_pwdata) | {27'h0, debug_stopped_event, 1'b0,
                                                         write_error_event, read_error_event,
                                                         report_event};
        s_apb_prdata <= irq_status;
      end else begin
        if (s_apb_pwrite) registers[address] = s_apb_pwdata;
        if (address == offset("ID")) s_apb_prdata <= 32'h5042_444d;
        else if (address == offset("DESC_CONSUMER")) s_apb_prdata <= descriptor_consumer;
        else if (address == offset("REPORT_PRODUCER")) s_apb_prdata <= report_producer;
        else if (address == offset("STATUS")) s_apb_prdata <= status_value;
        else if (address == offset("FRAME_REFERENCE_LO")) s_apb_prdata <= frame_reference[31:0];
        else if (address == offset("FRAME_REFERENCE_HI")) s_apb_prdata <= frame_reference[63:32];
        else if (address == offset("SAMPLES_DROPPED")) s_apb_prdata <= samples_dropped;
        else if (address >= offset(
                "REPORT_COUNT_BASE"
            ) && address < offset(
                "REPORT_COUNT_BASE"
            ) + 36)
          s_apb_prdata <= report_count[(address-offset("REPORT_COUNT_BASE"))/4];
        else if (address == offset(
                "MAX_LATENCY"
            ) || address == offset(
                "PAGES_IN_USE"
            ) || address == offset(
                "REPORTS_DISCARDED"
            ))
          s_apb_prdata <= 32'h0;
        else s_apb_prdata <= registers.exists(address) ? registers[address] : 32'h0;
      end
      if (s_apb_pwrite) s_apb_prdata <= 32'h0;
    end
  end

  // Keep the interrupt and the reference time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
      reference_taken <= 1'b0;
      frame_reference <= '0;
    end else begin
      irq_r <= (irq_status & register("IRQ_ENABLE")) != 0;
      if (i_frame_pulse && register("CONTROL") [0] && !reference_taken) begin
        reference_taken <= 1'b1;
        frame_reference <= i_sample_count;
      end
    end
  end

  // Drop samples of a carrier before its enabling rate change takes effect
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      samples_dropped   <= '0;
      first_number_seen <= 1'b0;
      for (int carrier = 0; carrier < 8; carrier++) carrier_frame_start[carrier] <= '0;
    end else if (s_axis_sample_tvalid && s_axis_sample_tready) begin
      logic [63:0] frame_start;
      frame_start = carrier_frame_start[s_axis_sample_tid];
      if (s_axis_sample_tuser[0]) begin
        if (!first_number_seen) begin
          first_number_seen <= 1'b1;
          first_number <= s_axis_sample_tuser[16:1];
          frame_start = frame_reference;
        end else
          frame_start = frame_reference + 64'(s_axis_sample_tuser[16:1] - first_number) *
              64'(register(
            "FRAME_PERIOD"
          ));
        carrier_frame_start[s_axis_sample_tid] <= frame_start;
      end
      if (frame_start < carrier_enable_time[s_axis_sample_tid])
        samples_dropped <= samples_dropped + 1;
    end
  end

  // Fetch one descriptor, write its rejection report, publish it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state <= FETCH_IDLE;
      descriptor_consumer <= '0;
      report_producer <= '0;
      for (int status = 0; status < 9; status++) report_count[status] <= '0;
      for (int carrier = 0; carrier < 8; carrier++) carrier_enable_time[carrier] <= '1;
      report_event <= 1'b0;
      read_error <= 1'b0;
      read_error_event <= 1'b0;
      write_error <= 1'b0;
      write_error_event <= 1'b0;
      read_valid <= 1'b0;
      write_address_valid <= 1'b0;
      write_valid <= 1'b0;
      m_axi_wlast <= 1'b0;
      beat <= 0;
      report_done <= 1'b0;
    end else begin
      report_done <= 1'b0;
      report_event <= 1'b0;
      read_error_event <= 1'b0;
      write_error_event <= 1'b0;
      case (state)
        FETCH_IDLE: begin
          if (!gates_closed && register(
                  "DESC_PRODUCER"
              ) != descriptor_consumer && report_producer - register(
                  "REPORT_CONSUMER"
              ) <= ring_mask(
                  "REPORT"
              )) begin
            read_valid <= 1'b1;
            m_axi_araddr <= base("DESC") + 64'((descriptor_consumer & ring_mask("DESC")) << 5);
            state <= FETCH_ADDRESS;
          end
        end
        FETCH_ADDRESS:
        if (m_axi_arready) begin
          read_valid <= 1'b0;
          beat <= 0;
          state <= FETCH_DATA;
        end
        FETCH_DATA:
        if (m_axi_rvalid && m_axi_rresp != 2'b00) begin
          read_error <= 1'b1;
          read_error_event <= !read_error;
          state <= m_axi_rlast ? HALTED : FETCH_DATA;
        end else if (m_axi_rvalid && read_error) begin
          if (m_axi_rlast) state <= HALTED;
        end else if (m_axi_rvalid) begin
          if (beat == 0) descriptor[127:0] <= m_axi_rdata;
          else descriptor[255:128] <= m_axi_rdata;
          beat <= beat + 1;
          if (m_axi_rlast) begin
            write_address_valid <= 1'b1;
            m_axi_awaddr <= base("REPORT") + 64'((report_producer & ring_mask("REPORT")) << 5);
            state <= WRITE_ADDRESS;
          end
        end
        WRITE_ADDRESS:
        if (m_axi_awready) begin
          write_address_valid <= 1'b0;
          write_valid <= 1'b1;
          m_axi_wdata <= {
            32'h0,
            descriptor_consumer,
            16'h0,
            descriptor[31:16],
            8'h0,
            descriptor[15:8],
            descriptor[7:0] == 8'h02 ? 8'd8 : 8'd5,
            descriptor[7:0]
          };
          m_axi_wlast <= 1'b0;
          state <= WRITE_FIRST;
        end
        WRITE_FIRST:
        if (m_axi_wready) begin
          m_axi_wdata <= '0;
          m_axi_wlast <= 1'b1;
          state <= WRITE_SECOND;
        end
        WRITE_SECOND:
        if (m_axi_wready) begin
          write_valid <= 1'b0;
          m_axi_wlast <= 1'b0;
          state <= WRITE_RESPONSE;
        end
        WRITE_RESPONSE:
        if (m_axi_bvalid && m_axi_bresp != 2'b00) begin
          write_error <= 1'b1;
          write_error_event <= 1'b1;
          state <= HALTED;
        end else if (m_axi_bvalid) begin
          report_done <= 1'b1;
          report_status <= descriptor[7:0] == 8'h02 ? 8'd8 : 8'd5;
          descriptor_consumer <= descriptor_consumer + 1;
          report_producer <= report_producer + 1;
          report_event <= 1'b1;
          if (descriptor[7:0] == 8'h02) begin
            report_count[8] <= report_count[8] + 1;
            if (descriptor[39:32] != 0 && descriptor[191:128] < carrier_enable_time[descriptor[10:8]])
              carrier_enable_time[descriptor[10:8]] <= descriptor[191:128];
          end else report_count[5] <= report_count[5] + 1;
          state <= FETCH_IDLE;
        end
        HALTED:  state <= HALTED;
        default: state <= FETCH_IDLE;
      endcase
    end
  end

  // Read a debug register as sampled in the setup phase
  function automatic logic [31:0] debug_read(int address);
    if (address == debug_offset("DBG_CTRL")) return debug_ctrl;
    if (address == debug_offset("DBG_STATUS"))
      return debug_cause | {30'h0, gates_closed && !stopped_r, stopped_r};
    if (address == debug_offset("DBG_EVENT_OUT")) return event_select;
    if (address == debug_offset("DBG_STEP_COUNT")) return step_count;
    if (address == debug_offset("DBG_PASS_COUNT")) return pass_count;
    if (address == debug_offset("DBG_GATE_STOPPED")) return gates_closed ? 32'hffff_ffff : 32'h0;
    if (address == debug_offset("DBG_GATE_STOPPED", 1)) return {31'h0, gates_closed};
    if (address == debug_offset("DBG_READ_SELECT")) return read_select;
    for (int monitor = 0; monitor < 4; monitor++) begin
      if (address == debug_offset("MON_CTRL", monitor, 32)) return monitor_ctrl[monitor];
      if (address == debug_offset("MON_MATCH", monitor, 32)) return monitor_match[monitor];
      if (address == debug_offset("MON_TAG", monitor, 32)) return monitor_tag[monitor];
      if (address == debug_offset("MON_HITS", monitor, 32)) return monitor_hits[monitor];
    end
    for (int part = 0; part < 8; part++)
    if (address == debug_offset("DBG_READ_DATA", part)) return read_data[32*part+:32];
    return registers.exists(address) ? registers[address] : 32'h0;
  endfunction

  // Show the selected readout object: no contexts, an empty pool, carriers as ingested
  always_ff @(posedge i_clk) begin
    read_data <= '0;
    if (read_select[2:0] == 3'd1) begin
      read_data[0] <= carrier_rate[read_select[10:8]] != 0;
      read_data[3:1] <= carrier_rate[read_select[10:8]];
      read_data[5:4] <= pending_count[read_select[10:8]];
      read_data[6] <= carrier_rate[read_select[10:8]] != 0;
      read_data[9:7] <= carrier_rate[read_select[10:8]];
      read_data[127:64] <= carrier_stamp[read_select[10:8]];
    end else if (read_select[2:0] == 3'd2) read_data[15:8] <= 8'd128;
  end

  // Track each carrier's rate and stream time as the ingest would
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int carrier = 0; carrier < 8; carrier++) begin
        carrier_rate[carrier]  <= '0;
        carrier_stamp[carrier] <= '0;
        pending_count[carrier] <= '0;
      end
    end else begin
      if (s_axis_sample_tvalid && s_axis_sample_tready) begin
        logic [ 2:0] rate;
        logic [63:0] frame_start;
        logic [ 2:0] carrier;
        carrier = s_axis_sample_tid;
        rate = carrier_rate[carrier];
        if (s_axis_sample_tuser[0]) begin
          frame_start = !first_number_seen ? frame_reference : frame_reference +
              64'(s_axis_sample_tuser[16:1] - first_number) * 64'(register("FRAME_PERIOD"));
          if (pending_count[carrier] != 0 && pending_time[carrier][0] <= frame_start) begin
            rate = pending_rate[carrier][0];
            pending_time[carrier][0] <= pending_time[carrier][1];
            pending_rate[carrier][0] <= pending_rate[carrier][1];
            pending_count[carrier]   <= pending_count[carrier] - 1;
          end
          carrier_rate[carrier] <= rate;
          if (rate != 0) carrier_stamp[carrier] <= frame_start;
        end else if (rate != 0) carrier_stamp[carrier] <= carrier_stamp[carrier] + (64'h1 << rate);
      end
      if (report_done && report_status == 8'd8) begin
        pending_time[descriptor[10:8]][pending_count[descriptor[10:8]]] <= descriptor[191:128];
        pending_rate[descriptor[10:8]][pending_count[descriptor[10:8]]] <= descriptor[34:32];
        pending_count[descriptor[10:8]] <= pending_count[descriptor[10:8]] + 1;
      end
    end
  end

  // Run the event network: commands in their completing cycle, gates EVENT_LATENCY cycles later
  always_ff @(posedge i_clk) begin
    logic stop_event;
    logic continue_event;
    logic step_event;
    logic [6:0] sources;
    logic [6:0] causes;
    logic [31:0] cause_next;
    if (!i_rst_n) begin
      stop_pipe <= '0;
      continue_pipe <= '0;
      gates_closed <= 1'b0;
      stopped_r <= 1'b0;
      debug_stopped_event <= 1'b0;
      debug_ctrl <= '0;
      debug_cause <= '0;
      event_select <= '0;
      step_count <= '0;
      pass_count <= '0;
      step_armed <= 1'b0;
      read_select <= '0;
      event_out_pipe <= '0;
      for (int monitor = 0; monitor < 4; monitor++) begin
        monitor_ctrl[monitor]  <= '0;
        monitor_match[monitor] <= '0;
        monitor_tag[monitor]   <= '0;
        monitor_hits[monitor]  <= '0;
      end
    end else begin
      stop_event = 1'b0;
      continue_event = 1'b0;
      step_event = 1'b0;
      sources = '0;
      causes = '0;
      cause_next = debug_cause;

      // Take register writes in the access phase
      if (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && debug_present) begin
        int address;
        address = int'(s_apb_paddr);
        if (address == debug_offset("DBG_CTRL")) begin
          debug_ctrl <= s_apb_pwdata & 32'h003f_0100;
          if (s_apb_pwdata[0]) begin
            stop_event = 1'b1;
            sources[4] = 1'b1;
            causes[4]  = 1'b1;
          end else if (s_apb_pwdata[2]) begin
            continue_event = 1'b1;
            step_armed <= 1'b1;
          end else if (s_apb_pwdata[1]) continue_event = 1'b1;
        end
        if (address == debug_offset("DBG_STATUS")) cause_next = debug_cause & ~s_apb_pwdata;
        if (address == debug_offset("DBG_EVENT_OUT")) event_select <= s_apb_pwdata & 32'h7f;
        if (address == debug_offset("DBG_STEP_COUNT")) step_count <= '0;
        if (address == debug_offset("DBG_PASS_COUNT")) pass_count <= '0;
        if (address == debug_offset("DBG_READ_SELECT")) read_select <= s_apb_pwdata & 32'h1f07;
        for (int monitor = 0; monitor < 4; monitor++) begin
          if (address == debug_offset("MON_CTRL", monitor, 32))
            monitor_ctrl[monitor] <= s_apb_pwdata & 32'h1371;
          if (address == debug_offset("MON_MATCH", monitor, 32))
            monitor_match[monitor] <= s_apb_pwdata & 32'hff77;
          if (address == debug_offset("MON_TAG", monitor, 32)) monitor_tag[monitor] <= s_apb_pwdata;
          if (address == debug_offset("MON_HITS", monitor, 32)) monitor_hits[monitor] <= '0;
        end
      end

      // Watch report writes with the monitors and the step trigger
      if (report_done) begin
        for (int monitor = 0; monitor < 4; monitor++) begin
          logic [31:0] control;
          logic [31:0] match;
          logic [31:0] tag;
          control = monitor_ctrl[monitor];
          match = monitor_match[monitor];
          tag = monitor_tag[monitor];
          if (control[0] && control[6:4] == 3'd5 &&
              ((descriptor[10:8] ^ match[2:0]) & match[6:4]) == 0 &&
              ((report_status[3:0] ^ match[11:8]) & match[15:12]) == 0 &&
              ((descriptor[31:16] ^ tag[15:0]) & tag[31:16]) == 0) begin
            monitor_hits[monitor] <= monitor_hits[monitor] + 1;
            sources[monitor] = 1'b1;
            if (control[12]) begin
              stop_event = 1'b1;
              causes[monitor] = 1'b1;
            end
          end
        end
        if (debug_ctrl[21:16] == 6'd2) pass_count <= pass_count + 1;
        if (step_armed && debug_ctrl[21:16] == 6'd2) begin
          step_armed <= 1'b0;
          step_event = 1'b1;
          stop_event = 1'b1;
          sources[6] = 1'b1;
          causes[6]  = 1'b1;
          step_count <= step_count + 1;
        end
      end
      sources[5] = i_debug_event;
      if (i_debug_event && debug_ctrl[8]) begin
        stop_event = 1'b1;
        causes[5]  = 1'b1;
      end

      // Deliver events to the gates after the network latency
      event_out_pipe <= {event_out_pipe[6:0], (sources & event_select[6:0]) != 0};
      debug_cause <= cause_next | {17'h0, causes, 8'h0};
      stop_pipe <= {stop_pipe[6:0], stop_event};
      continue_pipe <= {continue_pipe[6:0], continue_event};
      if (stop_pipe[event_latency-2]) gates_closed <= 1'b1;
      else if (continue_pipe[event_latency-2]) gates_closed <= 1'b0;
      stopped_r <= gates_closed && state inside {FETCH_IDLE, HALTED};
      debug_stopped_event <= gates_closed && state inside {FETCH_IDLE, HALTED} && !stopped_r;
    end
  end

endmodule
