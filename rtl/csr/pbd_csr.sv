// APB register file

module pbd_csr
  import pbd_pkg::*;
  import pbd_csr_pkg::*;
  import pbd_csr_defaults_pkg::*;
#(
    parameter int UNIT_IDLE_W = 11 + NUM_ENGINES
) (
    input logic i_clk,
    input logic i_rst_n,
    // Port reset of the APB response and interrupt registers
    input logic i_port_rst_n,

    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic [15:0] s_apb_paddr,
    input  logic [31:0] s_apb_pwdata,
    input  logic [ 3:0] s_apb_pstrb,
    // Every access is allowed whatever its protection
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        s_apb_pready,
    output logic [31:0] s_apb_prdata,
    output logic        s_apb_pslverr,

    output config_t                   o_config,
    input  status_t                   i_status,
    input  logic    [UNIT_IDLE_W-1:0] i_unit_idle,
    input  logic                      i_read_error,
    input  logic                      i_write_error,
    input  logic                      i_frame_mismatch,
    input  logic                      i_sample_dropped,
    input  logic                      i_report_valid,
    input  status_e                   i_report_status,
    input  logic    [           31:0] i_report_latency,
    input  logic                      i_report_discarded,
    output logic                      o_irq,

    // Debug register window
    output logic [15:0] o_debug_address,
    output logic [31:0] o_debug_write_data,
    output logic [ 3:0] o_debug_strobe,
    output logic        o_debug_write,
    input  logic [31:0] i_debug_read_value,
    input  logic        i_debug_read_defined,
    input  logic        i_debug_stopped
);

  localparam logic [ITER_W-1:0] ITERATION_LIMIT_MIN = ITER_W'(1);
  localparam logic [ITER_W-1:0] ITERATION_LIMIT_MAX = ITER_W'(MAX_ITERATIONS);
  localparam logic [15:0] APSK_RATIO_MIN = 16'h2000;
  localparam logic [15:0] APSK_RATIO_MAX = 16'h4000;

  // Word addresses below the debug window that hold registers, as groups of lanes
  localparam int READ_WORD_W = 8;
  localparam int READ_WORDS = 2 ** READ_WORD_W;
  localparam int READ_LANE_W = 4;
  localparam int READ_LANES = 2 ** READ_LANE_W;
  localparam int READ_GROUPS = READ_WORDS / READ_LANES;

  // Register state
  config_t config_r;
  logic [IRQ_EVENTS-1:0] irq_status_r, irq_status_nxt;
  logic [IRQ_EVENTS-1:0] irq_enable_r;
  logic [IRQ_EVENTS-1:0] events;
  logic [STICKY_EVENTS-1:1] sticky_r, sticky_nxt;
  logic irq_r;

  // APB request and response
  logic setup;
  logic in_window;
  logic access_r;
  logic window_r;
  logic write_r;
  logic [15:0] address_r;
  logic [31:0] write_data_r;
  logic [3:0] strobe_r;
  logic [WAIT_W-1:0] wait_count_r;
  logic debug_write_r;
  logic ready_r;
  logic [31:0] read_data_r;
  logic [READ_LANES-1:0] lane_r;
  logic [READ_GROUPS-1:0] group_r;
  logic [31:0] live_r[READ_GROUPS];
  logic error_r;
  logic complete;
  logic write;
  logic [31:0] read_words[READ_WORDS];
  logic [READ_WORDS-1:0] word_defined;
  logic [READ_WORDS-1:0] word_live;
  logic [READ_WORD_W-1:0] read_word;
  logic map_address;
  logic map_read;
  logic [READ_LANES-1:0] lane_select;
  logic [READ_GROUPS-1:0] group_select;
  logic [31:0] live_words[READ_GROUPS];
  logic [31:0] read_value;
  logic defined;

  // Statistics
  logic [31:0] report_count[REPORT_COUNTERS];
  logic [31:0] discarded_count;
  logic [31:0] dropped_count;
  logic [31:0] max_latency;

  // Apply byte strobes to a register word
  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [3:0] strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

  function automatic logic [4:0] clamp_size(input logic [4:0] value);
    return (32'(value) > RING_SIZE_LOG2_MAX) ? 5'(RING_SIZE_LOG2_MAX) : value;
  endfunction

  function automatic logic [ITER_W-1:0] clamp_iterations(input logic [ITER_W-1:0] value);
    if (value < ITERATION_LIMIT_MIN) return ITERATION_LIMIT_MIN;
    if (value > ITERATION_LIMIT_MAX) return ITERATION_LIMIT_MAX;
    return value;
  endfunction

  function automatic logic [15:0] clamp_ratio(input logic [15:0] value);
    if (value < APSK_RATIO_MIN) return APSK_RATIO_MIN;
    if (value > APSK_RATIO_MAX) return APSK_RATIO_MAX;
    return value;
  endfunction

  pbd_csr_stats u_stats (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_report_valid    (i_report_valid),
      .i_report_status   (i_report_status),
      .i_report_latency  (i_report_latency),
      .i_report_discarded(i_report_discarded),
      .i_sample_dropped  (i_sample_dropped),
      .o_report_count    (report_count),
      .o_discarded       (discarded_count),
      .o_dropped         (dropped_count),
      .o_max_latency     (max_latency)
  );

  // Commit a write in its completing cycle from the request taken in the setup phase. The
  // access phase always follows the setup phase, so the write needs no port in that cycle.
  assign setup = s_apb_psel && !s_apb_penable;
  assign in_window = s_apb_paddr[15:11] == ADDR_DEBUG_WINDOW[15:11];
  assign complete = access_r && ready_r;
  assign write = complete && write_r && !window_r && !error_r;

  // Lay out every word, and mark those the instance changes as live
  always_comb begin
    for (int slot = 0; slot < READ_WORDS; slot++) begin
      logic [15:0] address;
      logic [ 3:0] index;
      address = 16'(4 * slot);
      read_words[slot] = '0;
      word_defined[slot] = 1'b1;
      word_live[slot] = 1'b0;
      index = '0;

      case (address)
        ADDR_ID: read_words[slot] = ID_VALUE;
        ADDR_VERSION: read_words[slot] = VERSION_VALUE;
        ADDR_CTRL: begin
          read_words[slot][CTRL_ENABLE] = config_r.enable;
          read_words[slot][CTRL_EARLY_STOP_DISABLE] = config_r.early_stop_disable;
        end
        ADDR_STATUS: begin
          word_live[slot] = 1'b1;
          read_words[slot][STATUS_IDLE] = &i_unit_idle;
          read_words[slot][STATUS_FRAME_MISMATCH:STATUS_DESC_READ_ERROR] = sticky_r;
          read_words[slot][STATUS_UNIT_IDLE+:UNIT_IDLE_W] = i_unit_idle;
        end
        ADDR_IRQ_STATUS: begin
          word_live[slot] = 1'b1;
          read_words[slot][IRQ_EVENTS-1:0] = irq_status_r;
        end
        ADDR_IRQ_ENABLE: read_words[slot][IRQ_EVENTS-1:0] = irq_enable_r;
        ADDR_FRAME_PERIOD: read_words[slot] = config_r.frame_period;
        ADDR_FRAME_REF_LO: begin
          word_live[slot]  = 1'b1;
          read_words[slot] = i_status.frame_reference[31:0];
        end
        ADDR_FRAME_REF_HI: begin
          word_live[slot]  = 1'b1;
          read_words[slot] = i_status.frame_reference[63:32];
        end
        ADDR_DESC_BASE_LO: read_words[slot] = config_r.desc_base[31:0];
        ADDR_DESC_BASE_HI: read_words[slot] = config_r.desc_base[63:32];
        ADDR_DESC_SIZE_LOG2: read_words[slot][4:0] = config_r.desc_size_log2;
        ADDR_DESC_PRODUCER: read_words[slot] = config_r.desc_producer;
        ADDR_DESC_CONSUMER: begin
          word_live[slot]  = 1'b1;
          read_words[slot] = i_status.desc_consumer;
        end
        ADDR_REPORT_BASE_LO: read_words[slot] = config_r.report_base[31:0];
        ADDR_REPORT_BASE_HI: read_words[slot] = config_r.report_base[63:32];
        ADDR_REPORT_SIZE_LOG2: read_words[slot][4:0] = config_r.report_size_log2;
        ADDR_REPORT_PRODUCER: begin
          word_live[slot]  = 1'b1;
          read_words[slot] = i_status.report_producer;
        end
        ADDR_REPORT_CONSUMER: read_words[slot] = config_r.report_consumer;
        ADDR_SETUP_MARGIN: read_words[slot] = config_r.setup_margin;
        ADDR_DETECT: read_words[slot] = {12'd0, config_r.noise_shift, config_r.detect_threshold};
        ADDR_ITERATION_LIMIT: read_words[slot][ITER_W-1:0] = config_r.iteration_limit;
        ADDR_LOOP_GAINS: read_words[slot] = {16'd0, config_r.dd_gain, config_r.gardner_gain};
        ADDR_REPORTS_DISCARDED: begin
          word_live[slot]  = 1'b1;
          read_words[slot] = discarded_count;
        end
        ADDR_DROPPED_SAMPLES: begin
          word_live[slot]  = 1'b1;
          read_words[slot] = dropped_count;
        end
        ADDR_MAX_LATENCY: begin
          word_live[slot]  = 1'b1;
          read_words[slot] = max_latency;
        end
        ADDR_PAGES_IN_USE: begin
          word_live[slot]  = 1'b1;
          read_words[slot] = 32'(i_status.pages_in_use);
        end
        default: begin
          word_defined[slot] = 1'b0;
          if (address[15:5] == ADDR_UW_LENGTH[15:5]) begin
            word_defined[slot] = 1'b1;
            read_words[slot][7:0] = config_r.uw_length[address[4:2]];
          end else if (address >= ADDR_MF_TAP &&
                       address < ADDR_MF_TAP + 16'(4 * MF_UNIQUE_TAPS)) begin
            word_defined[slot] = 1'b1;
            index = 4'(address[7:2] - ADDR_MF_TAP[7:2]);
            read_words[slot][MF_TAP_W-1:0] = config_r.mf_taps[index];
          end else if (address[15:8] == ADDR_UW_SYMBOLS[15:8]) begin
            word_defined[slot] = 1'b1;
            read_words[slot]   = config_r.uw_symbols[address[7:5]][32*address[4:2]+:32];
          end else if (address[15:6] == ADDR_APSK_RATIO[15:6]) begin
            word_defined[slot] = 1'b1;
            read_words[slot][15:0] = config_r.apsk_ratio[address[5:2]];
          end else if (address[15:7] == ADDR_APSK_LABELS[15:7]) begin
            word_defined[slot] = 1'b1;
            read_words[slot]   = config_r.apsk_labels[address[6:3]][32*address[2]+:32];
          end else if (address >= ADDR_REPORT_COUNT &&
                       address < ADDR_REPORT_COUNT + 16'(4 * REPORT_COUNTERS)) begin
            word_defined[slot] = 1'b1;
            word_live[slot] = 1'b1;
            read_words[slot] = report_count[address[5:2]];
          end
        end
      endcase
    end
  end

  // Decode the port address into a lane and a group
  assign read_word = s_apb_paddr[READ_WORD_W+1:2];
  assign map_address = s_apb_paddr[15:READ_WORD_W+2] == '0 && s_apb_paddr[1:0] == 2'b00;
  assign map_read = map_address && !s_apb_pwrite;
  assign defined = map_address && word_defined[read_word];

  always_comb begin
    lane_select = '0;
    lane_select[read_word[READ_LANE_W-1:0]] = 1'b1;
    group_select = '0;
    group_select[read_word[READ_WORD_W-1:READ_LANE_W]] = map_read;
  end

  // Pick the live words of the addressed lane
  always_comb begin
    for (int group = 0; group < READ_GROUPS; group++) begin
      live_words[group] = '0;
      for (int lane = 0; lane < READ_LANES; lane++) begin
        if (word_live[group*READ_LANES+lane]) begin
          live_words[group] |= read_words[group*READ_LANES+lane] & {32{lane_select[lane]}};
        end
      end
    end
  end

  // Select the read word in the access phase from the registered lane and group, which keeps
  // the wide multiplexer off the paddr path. A live word comes from its sample of the setup
  // phase. Only an APB write changes any other word, and none can complete at the end of a setup
  // phase, so that word still holds its value of the setup phase.
  always_comb begin
    read_value = read_data_r;
    for (int slot = 0; slot < READ_WORDS; slot++) begin
      logic [31:0] word;
      word = word_live[slot] ? live_r[slot/READ_LANES] : read_words[slot];
      read_value |= word & {32{group_r[slot/READ_LANES] && lane_r[slot%READ_LANES]}};
    end
  end

  // Take the request in the setup phase and answer the window after its wait states. These
  // registers take the port reset, so that pready is low from the first reset edge and a setup
  // phase in the first cycle after reset is taken.
  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      access_r <= 1'b0;
      window_r <= 1'b0;
      write_r <= 1'b0;
      address_r <= '0;
      write_data_r <= '0;
      strobe_r <= '0;
      wait_count_r <= '0;
      debug_write_r <= 1'b0;
      ready_r <= 1'b0;
      read_data_r <= '0;
      lane_r <= '0;
      group_r <= '0;
      error_r <= 1'b0;
    end else begin
      debug_write_r <= 1'b0;
      if (complete) access_r <= 1'b0;
      if (setup) begin
        access_r <= 1'b1;
        window_r <= in_window;
        write_r <= s_apb_pwrite;
        address_r <= s_apb_paddr;
        write_data_r <= s_apb_pwdata;
        strobe_r <= s_apb_pstrb;
        wait_count_r <= WAIT_W'(DEBUG_WAIT_STATES - 1);
        ready_r <= !in_window;
        read_data_r <= '0;
        lane_r <= lane_select;
        group_r <= group_select;
        error_r <= !in_window && !defined;
      end else if (complete) begin
        error_r <= 1'b0;
      end else if (access_r && window_r) begin
        wait_count_r <= wait_count_r - 1'b1;
        if (wait_count_r == '0) begin
          ready_r <= 1'b1;
          read_data_r <= (write_r || !i_debug_read_defined) ? '0 : i_debug_read_value;
          error_r <= !i_debug_read_defined;
          debug_write_r <= write_r && i_debug_read_defined;
        end
      end else if (!access_r) begin
        ready_r <= 1'b1;
      end
    end
  end

  // Sample the live words in every cycle and without reset. Only the sample of a setup phase is
  // read, and the group register masks every other one.
  always_ff @(posedge i_clk) begin
    live_r <= live_words;
  end

  assign s_apb_pready = ready_r;
  assign s_apb_prdata = read_value;
  assign s_apb_pslverr = error_r;

  assign o_debug_address = address_r;
  assign o_debug_write_data = write_data_r;
  assign o_debug_strobe = strobe_r;
  assign o_debug_write = debug_write_r;

  // Write configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      config_r <= '0;
      config_r.frame_period <= FRAME_PERIOD_RESET;
      config_r.desc_size_log2 <= RING_SIZE_LOG2_RESET;
      config_r.report_size_log2 <= RING_SIZE_LOG2_RESET;
      config_r.setup_margin <= SETUP_MARGIN_RESET;
      config_r.detect_threshold <= DETECT_THRESHOLD_RESET;
      config_r.noise_shift <= NOISE_SHIFT_RESET;
      config_r.iteration_limit <= ITERATION_LIMIT_MAX;
      config_r.gardner_gain <= GARDNER_GAIN_RESET;
      config_r.dd_gain <= DD_GAIN_RESET;
      config_r.mf_taps <= MF_TAPS_RESET;
      for (int table_index = 0; table_index < APSK_TABLES; table_index++) begin
        config_r.apsk_ratio[table_index]  <= APSK_RATIO_RESET;
        config_r.apsk_labels[table_index] <= APSK_LABELS_RESET;
      end
      irq_enable_r <= '0;
    end else if (write) begin
      logic [15:0] address;
      logic [31:0] value;
      logic [ 3:0] index;
      address = address_r;
      index   = '0;
      case (address)
        ADDR_CTRL: begin
          value =
              merge({30'd0, config_r.early_stop_disable, config_r.enable}, write_data_r, strobe_r);
          config_r.enable <= value[CTRL_ENABLE];
          config_r.early_stop_disable <= value[CTRL_EARLY_STOP_DISABLE];
        end
        ADDR_IRQ_ENABLE: begin
          value = merge(32'(irq_enable_r), write_data_r, strobe_r);
          irq_enable_r <= value[IRQ_EVENTS-1:0];
        end
        ADDR_FRAME_PERIOD: begin
          value = merge(config_r.frame_period, write_data_r, strobe_r);
          config_r.frame_period <= {value[31:FRAME_PERIOD_ALIGN], FRAME_PERIOD_ALIGN'(0)};
        end
        ADDR_DESC_BASE_LO: begin
          value = merge(config_r.desc_base[31:0], write_data_r, strobe_r);
          config_r.desc_base[31:0] <= {value[31:RING_BASE_ALIGN], RING_BASE_ALIGN'(0)};
        end
        ADDR_DESC_BASE_HI: begin
          config_r.desc_base[63:32] <= merge(config_r.desc_base[63:32], write_data_r, strobe_r);
        end
        ADDR_DESC_SIZE_LOG2: begin
          value = merge(32'(config_r.desc_size_log2), write_data_r, strobe_r);
          config_r.desc_size_log2 <= clamp_size(value[4:0]);
        end
        ADDR_DESC_PRODUCER: begin
          config_r.desc_producer <= merge(config_r.desc_producer, write_data_r, strobe_r);
        end
        ADDR_REPORT_BASE_LO: begin
          value = merge(config_r.report_base[31:0], write_data_r, strobe_r);
          config_r.report_base[31:0] <= {value[31:RING_BASE_ALIGN], RING_BASE_ALIGN'(0)};
        end
        ADDR_REPORT_BASE_HI: begin
          config_r.report_base[63:32] <= merge(config_r.report_base[63:32], write_data_r, strobe_r);
        end
        ADDR_REPORT_SIZE_LOG2: begin
          value = merge(32'(config_r.report_size_log2), write_data_r, strobe_r);
          config_r.report_size_log2 <= clamp_size(value[4:0]);
        end
        ADDR_REPORT_CONSUMER: begin
          config_r.report_consumer <= merge(config_r.report_consumer, write_data_r, strobe_r);
        end
        ADDR_SETUP_MARGIN: begin
          config_r.setup_margin <= merge(config_r.setup_margin, write_data_r, strobe_r);
        end
        ADDR_DETECT: begin
          value = merge({12'd0, config_r.noise_shift, config_r.detect_threshold}, write_data_r,
                        strobe_r);
          config_r.detect_threshold <= value[15:0];
          config_r.noise_shift <= value[19:16];
        end
        ADDR_ITERATION_LIMIT: begin
          value = merge(32'(config_r.iteration_limit), write_data_r, strobe_r);
          config_r.iteration_limit <= clamp_iterations(value[ITER_W-1:0]);
        end
        ADDR_LOOP_GAINS: begin
          value = merge({16'd0, config_r.dd_gain, config_r.gardner_gain}, write_data_r, strobe_r);
          config_r.gardner_gain <= value[7:0];
          config_r.dd_gain <= value[15:8];
        end
        default: begin
          if (address[15:5] == ADDR_UW_LENGTH[15:5]) begin
            value = merge(32'(config_r.uw_length[address[4:2]]), write_data_r, strobe_r);
            config_r.uw_length[address[4:2]] <= value[7:0];
          end else if (address >= ADDR_MF_TAP &&
                       address < ADDR_MF_TAP + 16'(4 * MF_UNIQUE_TAPS)) begin
            index = 4'(address[7:2] - ADDR_MF_TAP[7:2]);
            value = merge(32'(config_r.mf_taps[index]), write_data_r, strobe_r);
            config_r.mf_taps[index] <= value[MF_TAP_W-1:0];
          end else if (address[15:8] == ADDR_UW_SYMBOLS[15:8]) begin
            config_r.uw_symbols[address[7:5]][32*address[4:2]+:32] <= merge(
                config_r.uw_symbols[address[7:5]][32*address[4:2]+:32], write_data_r, strobe_r);
          end else if (address[15:6] == ADDR_APSK_RATIO[15:6]) begin
            value = merge(32'(config_r.apsk_ratio[address[5:2]]), write_data_r, strobe_r);
            config_r.apsk_ratio[address[5:2]] <= clamp_ratio(value[15:0]);
          end else if (address[15:7] == ADDR_APSK_LABELS[15:7]) begin
            config_r.apsk_labels[address[6:3]][32*address[2]+:32] <= merge(
                config_r.apsk_labels[address[6:3]][32*address[2]+:32], write_data_r, strobe_r);
          end
        end
      endcase
    end
  end

  assign o_config = config_r;

  // Raise events, clear on a written one, events win
  assign events[IRQ_REPORT_WRITTEN] = i_report_valid;
  assign events[IRQ_DESC_READ_ERROR] = i_read_error;
  assign events[IRQ_REPORT_WRITE_ERROR] = i_write_error;
  assign events[IRQ_FRAME_MISMATCH] = i_frame_mismatch;
  assign events[IRQ_DEBUG_STOPPED] = i_debug_stopped;

  always_comb begin
    irq_status_nxt = irq_status_r;
    sticky_nxt = sticky_r;
    if (write && strobe_r[0]) begin
      if (address_r == ADDR_IRQ_STATUS) begin
        irq_status_nxt = irq_status_r & ~write_data_r[IRQ_EVENTS-1:0];
      end
      if (address_r == ADDR_STATUS) begin
        sticky_nxt = sticky_r & ~write_data_r[STICKY_EVENTS-1:1];
      end
    end
    irq_status_nxt = irq_status_nxt | events;
    sticky_nxt = sticky_nxt | events[STICKY_EVENTS-1:1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      sticky_r <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
      sticky_r <= sticky_nxt;
    end
  end

  // Register the interrupt on the port reset
  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

`ifndef SYNTHESIS
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
    s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  a_address_stable :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) s_apb_psel && !s_apb_penable |=> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ));

  a_setup_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) setup |-> !access_r);

  a_window_wait_states :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
    setup && in_window |=> !s_apb_pready ##1 !s_apb_pready ##1 !s_apb_pready ##1 !s_apb_pready
        ##1 s_apb_pready);

  a_other_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) setup && !in_window |=> s_apb_pready);

  a_error_only_completing :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) s_apb_pslverr |-> complete);

  a_debug_write_completing :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
    o_debug_write |-> complete && window_r && write_r);

  a_quiet_after_reset_edge :
  assert property (@(posedge i_clk) !i_port_rst_n |=> !s_apb_pready && !s_apb_pslverr && !o_irq)
  else $error("pbd_csr: pready, pslverr or irq high after a reset edge");

  a_held_words_stable :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n || !i_rst_n) setup |=> $stable(
      config_r
  ) && $stable(
      irq_enable_r
  ));

  // Reference word of the setup phase
  function automatic logic [31:0] setup_word(input logic [15:0] address);
    logic [31:0] word;
    word = '0;
    case (address)
      ADDR_ID: word = ID_VALUE;
      ADDR_VERSION: word = VERSION_VALUE;
      ADDR_CTRL: word = {30'd0, config_r.early_stop_disable, config_r.enable};
      ADDR_STATUS: word = (32'(i_unit_idle) << 16) | {28'd0, sticky_r, &i_unit_idle};
      ADDR_IRQ_STATUS: word = 32'(irq_status_r);
      ADDR_IRQ_ENABLE: word = 32'(irq_enable_r);
      ADDR_FRAME_PERIOD: word = config_r.frame_period;
      ADDR_FRAME_REF_LO: word = i_status.frame_reference[31:0];
      ADDR_FRAME_REF_HI: word = i_status.frame_reference[63:32];
      ADDR_DESC_BASE_LO: word = config_r.desc_base[31:0];
      ADDR_DESC_BASE_HI: word = config_r.desc_base[63:32];
      ADDR_DESC_SIZE_LOG2: word = 32'(config_r.desc_size_log2);
      ADDR_DESC_PRODUCER: word = config_r.desc_producer;
      ADDR_DESC_CONSUMER: word = i_status.desc_consumer;
      ADDR_REPORT_BASE_LO: word = config_r.report_base[31:0];
      ADDR_REPORT_BASE_HI: word = config_r.report_base[63:32];
      ADDR_REPORT_SIZE_LOG2: word = 32'(config_r.report_size_log2);
      ADDR_REPORT_PRODUCER: word = i_status.report_producer;
      ADDR_REPORT_CONSUMER: word = config_r.report_consumer;
      ADDR_SETUP_MARGIN: word = config_r.setup_margin;
      ADDR_DETECT: word = {12'd0, config_r.noise_shift, config_r.detect_threshold};
      ADDR_ITERATION_LIMIT: word = 32'(config_r.iteration_limit);
      ADDR_LOOP_GAINS: word = {16'd0, config_r.dd_gain, config_r.gardner_gain};
      ADDR_REPORTS_DISCARDED: word = discarded_count;
      ADDR_DROPPED_SAMPLES: word = dropped_count;
      ADDR_MAX_LATENCY: word = max_latency;
      ADDR_PAGES_IN_USE: word = 32'(i_status.pages_in_use);
      default: begin
        for (int entry = 0; entry < UW_ENTRIES; entry++) begin
          if (address == ADDR_UW_LENGTH + 16'(4 * entry)) word = 32'(config_r.uw_length[entry]);
          for (int part = 0; part < 8; part++) begin
            if (address == ADDR_UW_SYMBOLS + 16'(32 * entry + 4 * part)) begin
              word = config_r.uw_symbols[entry][32*part+:32];
            end
          end
        end
        for (int tap = 0; tap < MF_UNIQUE_TAPS; tap++) begin
          if (address == ADDR_MF_TAP + 16'(4 * tap)) word = 32'(config_r.mf_taps[tap]);
        end
        for (int table_index = 0; table_index < APSK_TABLES; table_index++) begin
          if (address == ADDR_APSK_RATIO + 16'(4 * table_index)) begin
            word = 32'(config_r.apsk_ratio[table_index]);
          end
          if (address == ADDR_APSK_LABELS + 16'(8 * table_index)) begin
            word = config_r.apsk_labels[table_index][31:0];
          end
          if (address == ADDR_APSK_LABELS + 16'(8 * table_index + 4)) begin
            word = config_r.apsk_labels[table_index][63:32];
          end
        end
        for (int status = 0; status < REPORT_COUNTERS; status++) begin
          if (address == ADDR_REPORT_COUNT + 16'(4 * status)) word = report_count[status];
        end
      end
    endcase
    return word;
  endfunction

  // Every read outside the debug window returns the word of its setup phase. The word is
  // formed here from the registers and inputs, apart from the lane, group and live samples.
  logic [31:0] setup_word_r;

  always_ff @(posedge i_clk) begin
    if (setup) setup_word_r <= setup_word(s_apb_paddr);
  end

  a_read_setup_word :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
    complete && !write_r && !window_r |-> s_apb_prdata == setup_word_r)
  else $error("pbd_csr: read of %h returned %h, not %h", address_r, s_apb_prdata, setup_word_r);

  a_iteration_limit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    config_r.iteration_limit >= ITERATION_LIMIT_MIN &&
      config_r.iteration_limit <= ITERATION_LIMIT_MAX);

  a_ring_size_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(config_r.report_size_log2) <= RING_SIZE_LOG2_MAX &&
      32'(config_r.desc_size_log2) <= RING_SIZE_LOG2_MAX);
`endif

endmodule
