// Sample pool and buffer manager

module pbd_pool
  import pbd_pkg::*;
  import pbd_ingest_pkg::*;
#(
    parameter int CONTEXTS = NUM_CONTEXTS,
    parameter int CARRIERS = NUM_CARRIERS,
    parameter int WORD_QUEUE_DEPTH = 16,
    parameter int OPEN_QUEUE_DEPTH = 4,
    parameter int READ_QUEUE_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    input logic   i_burst_valid,
    input burst_t i_burst,

    input  logic            i_sample_valid,
    output logic            o_sample_ready,
    input  stamped_sample_t i_sample,

    output logic o_window_valid,
    input  logic i_window_ready,
    output ctx_t o_window,

    output logic       o_fill_valid,
    input  logic       i_fill_ready,
    output pool_fill_t o_fill,

    input  logic                         i_det_read_valid,
    output logic                         o_det_read_ready,
    input  pool_read_t                   i_det_read,
    output logic                         o_det_data_valid,
    output logic       [POOL_DATA_W-1:0] o_det_data,

    input  logic                         i_coarse_read_valid,
    output logic                         o_coarse_read_ready,
    input  pool_read_t                   i_coarse_read,
    output logic                         o_coarse_data_valid,
    output logic       [POOL_DATA_W-1:0] o_coarse_data,

    input  logic                         i_dp_read_valid,
    output logic                         o_dp_read_ready,
    input  pool_read_t                   i_dp_read,
    output logic                         o_dp_data_valid,
    output logic       [POOL_DATA_W-1:0] o_dp_data,

    input  logic          i_det_release_valid,
    output logic          o_det_release_ready,
    input  pool_release_t i_det_release,
    input  logic          i_dp_release_valid,
    output logic          o_dp_release_ready,
    input  pool_release_t i_dp_release,

    output logic [CONTEXTS-1:0] o_aborted,
    output logic [CONTEXTS-1:0] o_open,
    output logic [CONTEXTS-1:0] o_cleared,

    output logic     o_outcome_valid,
    input  logic     i_outcome_ready,
    output outcome_t o_outcome,

    output logic [PAGE_W:0] o_pages_in_use,
    output logic            o_idle,
    output logic [     7:0] o_debug_state,
    // A reduced build has fewer contexts and leaves the upper bits unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t            i_debug_context,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [     7:0] o_debug_pages
);

  localparam int THRESHOLD_W = 8;
  localparam int FREE_COUNT_W = PAGE_W + 1;
  localparam int CTX_INDEX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int TABLE_ADDRESS_W = CTX_INDEX_W + TABLE_INDEX_W;

  typedef logic [CTX_INDEX_W-1:0] context_index_t;

  typedef struct packed {
    context_index_t ctx;
    status_e status;
  } ending_t;

  typedef struct packed {
    carrier_t carrier;
    logic [15:0] tag;
    logic [31:0] desc_index;
  } report_info_t;

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_WAIT,
    OUT_LOAD,
    OUT_SHOW
  } out_state_e;

  // Per-context state
  logic open_r[CONTEXTS];
  logic writing_r[CONTEXTS];
  logic started_r[CONTEXTS];
  logic notice_r[CONTEXTS];
  logic aborted_r[CONTEXTS];
  logic cleared_r[CONTEXTS];
  logic complete_r[CONTEXTS];
  logic dirty_r[CONTEXTS];
  logic [SAMPLE_COUNT_W-1:0] samples_r[CONTEXTS];
  page_index_t allocated_r[CONTEXTS];
  page_index_t base_r[CONTEXTS];
  page_t current_r[CONTEXTS];
  logic [THRESHOLD_W-1:0] threshold_r[CONTEXTS];
  gen_t gen_r[CONTEXTS];
  context_index_t burst_ctx;

  assign burst_ctx = CTX_INDEX_W'(i_burst.ctx);

  // Gather samples into words
  logic word_valid[SLOTS];
  logic word_ready[SLOTS];
  pool_word_t word[SLOTS];
  logic open_valid;
  logic open_ready;
  pool_word_t open_word;
  logic end_valid[2];
  ctx_t end_ctx[2];
  logic gather_busy;
  logic open_busy;

  pbd_pool_gather #(
      .WORD_QUEUE_DEPTH(WORD_QUEUE_DEPTH),
      .OPEN_QUEUE_DEPTH(OPEN_QUEUE_DEPTH),
      .CONTEXTS        (CONTEXTS),
      .CARRIERS        (CARRIERS)
  ) u_gather (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_burst_valid (i_burst_valid),
      .i_burst       (i_burst),
      .i_sample_valid(i_sample_valid),
      .o_sample_ready(o_sample_ready),
      .i_sample      (i_sample),
      .i_end_valid   (end_valid),
      .i_end_ctx     (end_ctx),
      .o_word_valid  (word_valid),
      .i_word_ready  (word_ready),
      .o_word        (word),
      .o_open_valid  (open_valid),
      .i_open_ready  (open_ready),
      .o_open        (open_word),
      .o_busy        (gather_busy),
      .o_open_busy   (open_busy)
  );

  // Free pages
  logic free_pop;
  logic free_available;
  logic free_pending;
  page_t free_page;
  logic free_push;
  page_t free_push_page;
  logic [FREE_COUNT_W-1:0] free_count;

  pbd_pool_freelist u_freelist (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pop       (free_pop),
      .o_available (free_available),
      .o_pending   (free_pending),
      .o_page      (free_page),
      .i_push      (free_push),
      .i_push_page (free_push_page),
      .o_free_count(free_count)
  );

  // Release engine
  context_index_t release_ctx;
  page_index_t written_pages;
  logic closing_valid;
  context_index_t closing_ctx;
  logic base_valid;
  page_index_t base_value;
  logic close_valid;
  logic [1:0] release_in_flight;
  logic release_busy;
  logic internal_valid;
  context_index_t internal_ctx;
  logic table_write_r;
  logic [TABLE_ADDRESS_W-1:0] table_address_r;
  page_t table_page_r;

  pbd_pool_release #(
      .CONTEXTS(CONTEXTS)
  ) u_release (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_det_valid     (i_det_release_valid),
      .o_det_ready     (o_det_release_ready),
      .i_det           (i_det_release),
      .i_dp_valid      (i_dp_release_valid),
      .o_dp_ready      (o_dp_release_ready),
      .i_dp            (i_dp_release),
      .i_internal_valid(internal_valid),
      .i_internal_ctx  (internal_ctx),
      .i_table_write   (table_write_r),
      .i_table_address (table_address_r),
      .i_table_page    (table_page_r),
      .o_active_ctx    (release_ctx),
      .i_allocated     (allocated_r[release_ctx]),
      .i_written       (written_pages),
      .i_base          (base_r[release_ctx]),
      .i_open          (open_r[release_ctx]),
      .o_closing_valid (closing_valid),
      .o_closing_ctx   (closing_ctx),
      .o_base_valid    (base_valid),
      .o_base          (base_value),
      .o_close_valid   (close_valid),
      .o_push_valid    (free_push),
      .o_push_page     (free_push_page),
      .o_in_flight     (release_in_flight),
      .o_busy          (release_busy)
  );

  // Count the pages the writer has finished, every page while it no longer writes the burst
  assign written_pages = writing_r[release_ctx] ?
      page_index_t'(samples_r[release_ctx] >> (PAGE_OFFSET_W + POSITION_W)) :
      allocated_r[release_ctx];

  // Take one word a cycle from the gather queues, an open word only when both are empty
  logic i2_valid_r;
  logic i2_open_r;
  pool_word_t i2_word_r;
  logic i3_valid_r;
  context_index_t i3_ctx_r;
  logic [SAMPLE_COUNT_W-1:0] i3_samples_r;
  logic rotate_r;
  logic stall;
  logic advance;
  logic take[SLOTS];
  logic take_open;

  assign advance = !i2_valid_r || !stall;

  always_comb begin
    take[0]   = advance && word_valid[0] && (!rotate_r || !word_valid[1]);
    take[1]   = advance && word_valid[1] && (rotate_r || !word_valid[0]);
    take_open = advance && open_valid && !word_valid[0] && !word_valid[1];
    for (int j = 0; j < SLOTS; j++) begin
      word_ready[j] = take[j];
    end
  end

  assign open_ready = take_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i2_valid_r <= 1'b0;
      i2_open_r  <= 1'b0;
      rotate_r   <= 1'b0;
    end else if (advance) begin
      i2_valid_r <= take[0] || take[1] || take_open;
      i2_open_r  <= take_open;
      if (take[0] || take[1]) begin
        rotate_r <= take[0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      if (take[0] || take[1]) begin
        i2_word_r <= take[1] ? word[1] : word[0];
      end else begin
        i2_word_r <= open_word;
      end
    end
  end

  // Place the word in its page, taking a new page where it starts one
  context_index_t i2_ctx;
  page_index_t page_index;
  logic current;
  logic storing;
  logic writing;
  logic need_page;
  logic same_page;
  logic table_full;
  logic fail;
  logic write;
  logic allocate;
  logic over_capacity;
  logic abort;
  logic overrun;
  logic [SAMPLE_COUNT_W-1:0] i2_samples;
  logic [SAMPLE_COUNT_W-1:0] held_samples;
  logic stale;

  assign i2_ctx = CTX_INDEX_W'(i2_word_r.ctx);

  // Drop an open word that a later write of its burst has overtaken
  assign i2_samples = {i2_word_r.word, i2_word_r.position} + 1'b1;
  assign held_samples = (i3_valid_r && i3_ctx_r == i2_ctx) ? i3_samples_r : samples_r[i2_ctx];
  assign stale = i2_open_r && ({i2_word_r.word, i2_word_r.position} < held_samples);

  assign page_index = page_index_t'(i2_word_r.word[BURST_WORD_W-1:PAGE_OFFSET_W]);
  // A word gathered for an earlier burst of the context is dropped
  assign current = i2_word_r.gen == gen_r[i2_ctx];
  assign storing = i2_valid_r && current && writing_r[i2_ctx] &&
      !(closing_valid && closing_ctx == i2_ctx);
  assign writing = storing && !stale;
  assign need_page = !started_r[i2_ctx] || page_index == allocated_r[i2_ctx];
  assign same_page = started_r[i2_ctx] && page_index == allocated_r[i2_ctx] - 1'b1;
  assign table_full = started_r[i2_ctx] &&
      (page_index - base_r[i2_ctx]) >= page_index_t'(PAGE_TABLE_ENTRIES);

  // A page still on its way back from the store is waited for, not reported as missing.
  // The stall leaves out the staleness compare to keep it off the take path. A stale word
  // never needs a page, since the later write that overtook it has taken that page.
  assign stall = storing && need_page && !table_full && !free_available && free_pending;
  assign fail = writing && (need_page ? (table_full || (!free_available && !free_pending)) :
      !same_page);
  assign write = writing && !stall && !fail;
  assign allocate = write && need_page;
  assign free_pop = allocate;

  assign over_capacity = fail && !started_r[i2_ctx];
  assign abort = fail && started_r[i2_ctx] && notice_r[i2_ctx];
  assign overrun = fail && started_r[i2_ctx] && !notice_r[i2_ctx];

  // Sweep the contexts while disabled
  // The ingest drops every sample while the enable is clear, and a burst still being stored
  // would wait for ever, so the sweep ends it. It keeps clear of the writer stages and of a
  // context that is being closed or taken again, and comes back to it one round later.
  logic disabled_r;
  context_index_t sweep_ctx_r;
  logic sweep;
  logic sweep_empty;
  logic sweep_overrun;
  logic sweep_abort;
  logic drop;
  context_index_t drop_ctx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disabled_r  <= 1'b1;
      sweep_ctx_r <= '0;
    end else begin
      disabled_r  <= !i_enable;
      sweep_ctx_r <= sweep_ctx_r + 1'b1;
    end
  end

  assign sweep = disabled_r && !i2_valid_r && !i3_valid_r && writing_r[sweep_ctx_r] &&
      !(closing_valid && closing_ctx == sweep_ctx_r) &&
      !(i_burst_valid && burst_ctx == sweep_ctx_r);
  assign sweep_empty = sweep && !started_r[sweep_ctx_r];
  assign sweep_overrun = sweep && started_r[sweep_ctx_r] && !notice_r[sweep_ctx_r];
  assign sweep_abort = sweep && started_r[sweep_ctx_r] && notice_r[sweep_ctx_r];

  // End a burst for a failed word or for the sweep, which never meet
  assign drop = fail || sweep;
  assign drop_ctx = i2_valid_r ? i2_ctx : sweep_ctx_r;
  assign internal_valid = overrun || sweep_overrun;
  assign internal_ctx = drop_ctx;

  assign end_valid[0] = drop;
  assign end_ctx[0] = ctx_t'(drop_ctx);
  assign end_valid[1] = closing_valid;
  assign end_ctx[1] = ctx_t'(closing_ctx);

  // Register the bank write and the page table update
  logic i3_last_r;
  bank_t i3_bank_r;
  bank_addr_t i3_address_r;
  pool_data_t i3_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i3_valid_r    <= 1'b0;
      table_write_r <= 1'b0;
    end else begin
      i3_valid_r    <= write;
      table_write_r <= allocate;
    end
  end

  always_ff @(posedge i_clk) begin
    i3_ctx_r <= i2_ctx;
    i3_samples_r <= i2_samples;
    i3_last_r <= i2_word_r.last;
    i3_bank_r <= i2_word_r.word[BANK_W-1:0];
    i3_address_r <= {
      allocate ? free_page : current_r[i2_ctx], i2_word_r.word[PAGE_OFFSET_W-1:BANK_W]
    };
    i3_data_r <= i2_word_r.data;
    table_address_r <= {i2_ctx, page_index[TABLE_INDEX_W-1:0]};
    table_page_r <= free_page;
  end

  // Commit the written word
  logic [WORD_COUNT_W-1:0] i2_count;
  logic notice;
  logic window_push_r;
  logic window_ready;

  // Decide the window notice with the write so that the next word of the burst sees it
  assign i2_count = WORD_COUNT_W'(i2_word_r.word) + 1'b1;
  assign notice = write && !i2_open_r && !notice_r[i2_ctx] &&
      (i2_count >= WORD_COUNT_W'(threshold_r[i2_ctx]) || i2_word_r.last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_push_r <= 1'b0;
    end else begin
      window_push_r <= notice;
    end
  end

  // Each context is queued at most once, so neither queue needs its count.
  /* verilator lint_off PINCONNECTEMPTY */
  pbd_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(CONTEXTS)
  ) u_window (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(window_push_r),
      .o_ready(window_ready),
      .i_data (ctx_t'(i3_ctx_r)),
      .o_valid(o_window_valid),
      .i_ready(i_window_ready),
      .o_data (o_window),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Pick the next fill notice round robin
  logic fill_valid_r;
  pool_fill_t fill_r;
  context_index_t fill_last_r;
  logic fill_take;
  logic fill_pick_valid;
  context_index_t fill_pick;

  assign fill_take = !fill_valid_r || i_fill_ready;

  always_comb begin
    fill_pick_valid = 1'b0;
    fill_pick = '0;
    for (int step = CONTEXTS; step >= 1; step--) begin
      context_index_t index;
      index = fill_last_r + CTX_INDEX_W'(step);
      if (dirty_r[index]) begin
        fill_pick_valid = 1'b1;
        fill_pick = index;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= 1'b0;
      fill_last_r  <= '0;
    end else if (fill_take) begin
      fill_valid_r <= fill_pick_valid;
      if (fill_pick_valid) begin
        fill_last_r <= fill_pick;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_take) begin
      fill_r.ctx      <= ctx_t'(fill_pick);
      fill_r.samples  <= samples_r[fill_pick];
      fill_r.complete <= complete_r[fill_pick];
      fill_r.gen      <= gen_r[fill_pick];
    end
  end

  assign o_fill_valid = fill_valid_r;
  assign o_fill = fill_r;

  // Update the per-context state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int x = 0; x < CONTEXTS; x++) begin
        open_r[x]     <= 1'b0;
        writing_r[x]  <= 1'b0;
        started_r[x]  <= 1'b0;
        notice_r[x]   <= 1'b0;
        aborted_r[x]  <= 1'b0;
        cleared_r[x]  <= 1'b0;
        complete_r[x] <= 1'b0;
        dirty_r[x]    <= 1'b0;
      end
    end else begin
      if (fill_take && fill_pick_valid) begin
        dirty_r[fill_pick] <= 1'b0;
      end

      if (i3_valid_r) begin
        dirty_r[i3_ctx_r] <= 1'b1;
        if (i3_last_r) begin
          complete_r[i3_ctx_r] <= 1'b1;
          writing_r[i3_ctx_r]  <= 1'b0;
        end
      end

      if (allocate) begin
        started_r[i2_ctx] <= 1'b1;
      end
      if (notice) begin
        notice_r[i2_ctx] <= 1'b1;
      end
      if (drop) begin
        writing_r[drop_ctx] <= 1'b0;
        dirty_r[drop_ctx]   <= 1'b0;
        if (over_capacity || sweep_empty) begin
          open_r[drop_ctx] <= 1'b0;
        end
        if (abort || sweep_abort) begin
          aborted_r[drop_ctx] <= 1'b1;
        end
        if (sweep_abort) begin
          cleared_r[drop_ctx] <= 1'b1;
        end
      end

      if (closing_valid) begin
        writing_r[closing_ctx] <= 1'b0;
        dirty_r[closing_ctx]   <= 1'b0;
      end
      if (close_valid) begin
        open_r[release_ctx]    <= 1'b0;
        writing_r[release_ctx] <= 1'b0;
        aborted_r[release_ctx] <= 1'b0;
        dirty_r[release_ctx]   <= 1'b0;
      end

      if (i_burst_valid) begin
        open_r[burst_ctx]     <= 1'b1;
        writing_r[burst_ctx]  <= 1'b1;
        started_r[burst_ctx]  <= 1'b0;
        notice_r[burst_ctx]   <= 1'b0;
        aborted_r[burst_ctx]  <= 1'b0;
        cleared_r[burst_ctx]  <= 1'b0;
        complete_r[burst_ctx] <= 1'b0;
        dirty_r[burst_ctx]    <= 1'b0;
      end
    end
  end

  // Words up to the last window sample: S0 + 64 + 2 * uw_length + filter tail
  logic [  THRESHOLD_W:0] window_last_sample;
  logic [THRESHOLD_W-1:0] window_words;

  assign window_last_sample = (THRESHOLD_W + 1)'(WINDOW_BASE_SAMPLES) + {i_burst.uw_length, 1'b0};
  assign window_words = THRESHOLD_W'(window_last_sample >> 2) + 1'b1;

  // Page counters take a reset because the ownership check sums them over every context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int x = 0; x < CONTEXTS; x++) begin
        allocated_r[x] <= '0;
        base_r[x]      <= '0;
      end
    end else begin
      if (allocate) begin
        allocated_r[i2_ctx] <= page_index + 1'b1;
        if (!started_r[i2_ctx]) begin
          base_r[i2_ctx] <= page_index;
        end
      end
      if (base_valid) begin
        base_r[release_ctx] <= base_value;
      end
      if (i_burst_valid) begin
        allocated_r[burst_ctx] <= '0;
        base_r[burst_ctx]      <= '0;
      end
    end
  end

  // Count the samples each burst holds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int x = 0; x < CONTEXTS; x++) begin
        samples_r[x] <= '0;
      end
    end else begin
      if (i3_valid_r) begin
        samples_r[i3_ctx_r] <= i3_samples_r;
      end
      if (i_burst_valid) begin
        samples_r[burst_ctx] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (allocate) begin
      current_r[i2_ctx] <= free_page;
    end
    if (i_burst_valid) begin
      threshold_r[burst_ctx] <= window_words;
      gen_r[burst_ctx]       <= i_burst.gen;
    end
  end

  // Queue the bursts the pool ends itself, then report them
  logic ending_valid;
  logic ending_ready;
  logic ending_take;
  ending_t ending_push;
  ending_t ending;
  out_state_e out_state_r;
  ending_t out_ending_r;
  report_info_t info_write;
  report_info_t info_read;
  logic outcome_valid_r;
  outcome_t outcome_r;

  assign ending_push.ctx = drop_ctx;
  assign ending_push.status = over_capacity ? STATUS_OVER_CAPACITY : STATUS_OVERRUN;

  // Hold an overrun until its own release has closed the context. The outcome lets the context
  // be taken again, and a release still queued would otherwise free the next burst.
  assign ending_take = (out_state_r == OUT_IDLE) && ending_valid && !open_r[ending.ctx];

  /* verilator lint_off PINCONNECTEMPTY */
  pbd_fifo #(
      .WIDTH($bits(ending_t)),
      .DEPTH(CONTEXTS)
  ) u_endings (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(over_capacity || overrun || sweep_empty || sweep_overrun),
      .o_ready(ending_ready),
      .i_data (ending_push),
      .o_valid(ending_valid),
      .i_ready(ending_take),
      .o_data (ending),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign info_write.carrier = i_burst.carrier;
  assign info_write.tag = i_burst.tag;
  assign info_write.desc_index = i_burst.desc_index;

  pbd_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH($bits(report_info_t))
  ) u_info (
      .i_clk          (i_clk),
      .i_write        (i_burst_valid),
      .i_write_address(burst_ctx),
      .i_write_data   (info_write),
      .i_read         (ending_take),
      .i_read_address (ending.ctx),
      .o_read_data    (info_read)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_state_r     <= OUT_IDLE;
      outcome_valid_r <= 1'b0;
    end else begin
      case (out_state_r)
        OUT_IDLE: if (ending_take) out_state_r <= OUT_WAIT;
        OUT_WAIT: out_state_r <= OUT_LOAD;
        OUT_LOAD: begin
          out_state_r     <= OUT_SHOW;
          outcome_valid_r <= 1'b1;
        end
        default: begin
          if (i_outcome_ready) begin
            out_state_r     <= OUT_IDLE;
            outcome_valid_r <= 1'b0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (ending_take) begin
      out_ending_r <= ending;
    end
    if (out_state_r == OUT_LOAD) begin
      outcome_r.ctx        <= ctx_t'(out_ending_r.ctx);
      outcome_r.has_ctx    <= 1'b1;
      outcome_r.status     <= out_ending_r.status;
      outcome_r.desc_type  <= DESC_BURST;
      outcome_r.carrier    <= info_read.carrier;
      outcome_r.tag        <= info_read.tag;
      outcome_r.desc_index <= info_read.desc_index;
    end
  end

  assign o_outcome_valid = outcome_valid_r;
  assign o_outcome = outcome_r;

  // Read ports and banks
  logic port_read_valid[READ_PORTS];
  logic port_read_ready[READ_PORTS];
  pool_read_t port_read[READ_PORTS];
  logic request_valid[READ_PORTS];
  bank_request_t request[READ_PORTS];
  logic grant[READ_PORTS];
  logic port_busy[READ_PORTS];
  logic data_valid[READ_PORTS];
  pool_data_t data[READ_PORTS];

  assign port_read_valid[0] = i_det_read_valid;
  assign port_read[0] = i_det_read;
  assign port_read_valid[1] = i_coarse_read_valid;
  assign port_read[1] = i_coarse_read;
  assign port_read_valid[2] = i_dp_read_valid;
  assign port_read[2] = i_dp_read;

  for (genvar p = 0; p < READ_PORTS; p++) begin : g_port
    pbd_pool_reader #(
        .QUEUE_DEPTH(READ_QUEUE_DEPTH),
        .CONTEXTS   (CONTEXTS)
    ) u_reader (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_read_valid   (port_read_valid[p]),
        .o_read_ready   (port_read_ready[p]),
        .i_read         (port_read[p]),
        .i_table_write  (table_write_r),
        .i_table_address(table_address_r),
        .i_table_page   (table_page_r),
        .o_request_valid(request_valid[p]),
        .o_request      (request[p]),
        .i_grant        (grant[p]),
        .o_busy         (port_busy[p])
    );
  end

  pbd_pool_banks u_banks (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_write_valid  (i3_valid_r),
      .i_write_bank   (i3_bank_r),
      .i_write_address(i3_address_r),
      .i_write_data   (i3_data_r),
      .i_request_valid(request_valid),
      .i_request      (request),
      .o_grant        (grant),
      .o_data_valid   (data_valid),
      .o_data         (data)
  );

  assign o_det_read_ready = port_read_ready[0];
  assign o_coarse_read_ready = port_read_ready[1];
  assign o_dp_read_ready = port_read_ready[2];
  assign o_det_data_valid = data_valid[0];
  assign o_det_data = data[0];
  assign o_coarse_data_valid = data_valid[1];
  assign o_coarse_data = data[1];
  assign o_dp_data_valid = data_valid[2];
  assign o_dp_data = data[2];

  // Status toward the register file
  logic [PAGE_W:0] pages_in_use_r;
  logic idle_r;
  logic any_open;

  always_comb begin
    any_open = 1'b0;
    for (int x = 0; x < CONTEXTS; x++) begin
      any_open = any_open || open_r[x];
      o_aborted[x] = aborted_r[x];
      o_open[x] = open_r[x];
      o_cleared[x] = cleared_r[x];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pages_in_use_r <= '0;
      idle_r         <= 1'b0;
    end else begin
      pages_in_use_r <= (PAGE_W + 1)'(NUM_PAGES) - free_count;
      idle_r <= !any_open && !gather_busy && !open_busy && !i2_valid_r && !i3_valid_r &&
          !release_busy &&
          !port_busy[0] && !port_busy[1] && !port_busy[2] && !ending_valid &&
          (out_state_r == OUT_IDLE) && !fill_valid_r && !o_window_valid;
    end
  end

  assign o_pages_in_use = pages_in_use_r;
  assign o_idle = idle_r;
  assign o_debug_state = 8'(out_state_r);

  // Register the pages held by the context the readout selects
  logic [7:0] debug_pages_r;
  context_index_t debug_ctx;

  assign debug_ctx = CTX_INDEX_W'(i_debug_context);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      debug_pages_r <= '0;
    end else begin
      debug_pages_r <= 8'(page_index_t'(allocated_r[debug_ctx] - base_r[debug_ctx]));
    end
  end

  assign o_debug_pages = debug_pages_r;

  // Reject sizes outside the reduced-layout rules
  // Context and carrier indexes wrap at their width, in the sweep, the fill notices, the page
  // tables and the gather slots. The gathered word queues keep room for the six words that the
  // input credit lets in after it is granted.
  if (CONTEXTS < 2 || CONTEXTS > NUM_CONTEXTS || (CONTEXTS & (CONTEXTS - 1)) != 0)
  begin : g_contexts_not_allowed
    $error("pbd_pool: CONTEXTS (%0d) must be a power of two from 2 to %0d", CONTEXTS, NUM_CONTEXTS);
  end
  if (CARRIERS < 2 || CARRIERS > NUM_CARRIERS || (CARRIERS & (CARRIERS - 1)) != 0)
  begin : g_carriers_not_allowed
    $error("pbd_pool: CARRIERS (%0d) must be a power of two from 2 to %0d", CARRIERS, NUM_CARRIERS);
  end
  if (WORD_QUEUE_DEPTH < 6 || WORD_QUEUE_DEPTH > 16) begin : g_word_queue_not_allowed
    $error("pbd_pool: WORD_QUEUE_DEPTH (%0d) must be from 6 to 16", WORD_QUEUE_DEPTH);
  end
  if (OPEN_QUEUE_DEPTH < 1 || OPEN_QUEUE_DEPTH > 4) begin : g_open_queue_not_allowed
    $error("pbd_pool: OPEN_QUEUE_DEPTH (%0d) must be from 1 to 4", OPEN_QUEUE_DEPTH);
  end
  if (READ_QUEUE_DEPTH < 1 || READ_QUEUE_DEPTH > 8) begin : g_read_queue_not_allowed
    $error("pbd_pool: READ_QUEUE_DEPTH (%0d) must be from 1 to 8", READ_QUEUE_DEPTH);
  end

`ifndef SYNTHESIS
  // Count the pages held by bursts
  int   held_pages;
  logic table_overflow;

  always_comb begin
    held_pages = 0;
    table_overflow = 1'b0;
    for (int x = 0; x < CONTEXTS; x++) begin
      held_pages = held_pages + int'(page_index_t'(allocated_r[x] - base_r[x]));
      if (int'(page_index_t'(allocated_r[x] - base_r[x])) > PAGE_TABLE_ENTRIES) begin
        table_overflow = 1'b1;
      end
    end
  end

  a_one_owner_per_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(free_count) + held_pages + int'(release_in_flight) == NUM_PAGES);

  a_table_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !table_overflow);

  a_burst_on_free_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_burst_valid |-> !open_r[burst_ctx]);

  a_window_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_push_r |-> window_ready);

  a_ending_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    over_capacity || overrun || sweep_empty || sweep_overrun |-> ending_ready);

  a_sweep_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep |-> !fail && !write);

  a_sweep_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep |-> disabled_r);

  // A context is swept only while it is open and still stored to
  a_sweep_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sweep |-> open_r[sweep_ctx_r] && !complete_r[sweep_ctx_r]);

  // Once disabled with the writer stages empty, no burst is stored to for longer than a sweep
  logic [CTX_W:0] quiet_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !disabled_r || i2_valid_r || i3_valid_r || i_burst_valid || closing_valid) begin
      quiet_cycles_r <= '0;
    end else if (quiet_cycles_r != '1) begin
      quiet_cycles_r <= quiet_cycles_r + 1'b1;
    end
  end

  a_sweep_ends_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(quiet_cycles_r) > CONTEXTS |-> !writing_r[sweep_ctx_r]);

  a_written_word_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write |-> i2_word_r.gen == gen_r[i2_ctx] && open_r[i2_ctx]);

  a_notice_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_take && fill_pick_valid |-> open_r[fill_pick]);

  a_fill_grows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i3_valid_r |-> i3_samples_r > samples_r[i3_ctx_r]);

  a_open_not_closing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i2_valid_r && i2_open_r |-> !i2_word_r.last && i2_word_r.position != 2'd3);

  a_words_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i2_valid_r && writing && !need_page |-> same_page);

  a_stale_has_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) storing && stale |-> !need_page);

  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid && !i_fill_ready |=> o_fill_valid && $stable(
      o_fill
  ));

  a_outcome_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_outcome_valid && !i_outcome_ready |=> o_outcome_valid && $stable(
      o_outcome
  ));

  for (genvar p = 0; p < READ_PORTS; p++) begin : g_read_check
    pool_read_t request_seen;
    context_index_t request_index;

    assign request_seen  = port_read[p];
    assign request_index = CTX_INDEX_W'(request_seen.ctx);

    a_read_held_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_read_valid[p] && port_read_ready[p] |->
        open_r[request_index] && started_r[request_index] &&
        32'(request_seen.word) * SAMPLES_PER_WORD < 32'(samples_r[request_index]) &&
        page_index_t'(request_seen.word[WORD_COUNT_W-1:PAGE_OFFSET_W]) >= base_r[request_index])
    else
      $error(
          "pbd_pool: port %0d read ctx %0d word %0d outside the words held",
          p,
          request_seen.ctx,
          request_seen.word
      );
  end
`endif

endmodule
