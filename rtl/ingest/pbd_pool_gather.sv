// Pool sample gather per burst

module pbd_pool_gather
  import pbd_pkg::*;
  import pbd_ingest_pkg::*;
#(
    // Ten words below the ready threshold, because eight carriers with two open windows can
    // leave nine words queued at the full input rate. Six more cover the ready register and
    // the compare stages.
    parameter int WORD_QUEUE_DEPTH = 16,
    parameter int OPEN_QUEUE_DEPTH = 4,
    parameter int CONTEXTS = NUM_CONTEXTS,
    parameter int CARRIERS = NUM_CARRIERS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_burst_valid,
    // Only the fields that place samples are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_t i_burst,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic            i_sample_valid,
    output logic            o_sample_ready,
    input  stamped_sample_t i_sample,

    input logic i_end_valid[2],
    input ctx_t i_end_ctx  [2],

    output logic       o_word_valid[SLOTS],
    input  logic       i_word_ready[SLOTS],
    output pool_word_t o_word      [SLOTS],

    output logic       o_open_valid,
    input  logic       i_open_ready,
    output pool_word_t o_open,

    output logic o_busy,
    output logic o_open_busy
);

  localparam int QUEUE_COUNT_W = $clog2(WORD_QUEUE_DEPTH + 1);
  localparam int PENDING_W = CTX_W + 1;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int ORDER_W = CTX_W + 1;
  localparam int CTX_INDEX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int CARRIER_INDEX_W = (CARRIERS > 1) ? $clog2(CARRIERS) : 1;

  typedef struct packed {
    stime_t window_start;
    logic [15:0] sample_count;
    logic [2:0] rate_k;
    gen_t gen;
  } burst_params_t;

  // Queue entry: the context and the low bits of its carrier sequence number
  typedef struct packed {
    ctx_t ctx;
    logic [ORDER_W-1:0] order;
  } waiting_t;

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_ENTRY,
    LOAD_CHECK,
    LOAD_WAIT,
    LOAD_WRITE
  } load_state_e;

  // Bursts waiting for a slot, one queue per carrier
  ctx_t head_r[CARRIERS];
  ctx_t tail_r[CARRIERS];
  logic [PENDING_W-1:0] pending_r[CARRIERS];

  // The burst that each context holds while it waits
  logic waiting_r[CONTEXTS];
  carrier_t waiting_carrier_r[CONTEXTS];
  logic [ORDER_W-1:0] waiting_order_r[CONTEXTS];

  // Open slots, two per carrier
  logic slot_valid_r[CARRIERS][SLOTS];
  ctx_t slot_ctx_r[CARRIERS][SLOTS];
  stime_t slot_start_r[CARRIERS][SLOTS];
  logic [15:0] slot_last_r[CARRIERS][SLOTS];
  logic [2:0] slot_k_r[CARRIERS][SLOTS];
  logic [15:0] slot_open_from_r[CARRIERS][SLOTS];
  gen_t slot_gen_r[CARRIERS][SLOTS];
  sample_t slot_partial_r[CARRIERS][SLOTS][SAMPLES_PER_WORD-1];

  // Slot loader
  load_state_e load_state_r;
  carrier_t load_carrier_r;
  logic [SLOT_W-1:0] load_slot_r;
  ctx_t load_ctx_r;
  logic [ORDER_W-1:0] load_order_r;
  logic load_live;
  waiting_t entry_write;
  waiting_t entry_read;
  logic pick_valid;
  carrier_t pick_carrier;
  logic [SLOT_W-1:0] pick_slot;
  burst_params_t params_write;
  burst_params_t params_read;
  logic [15:0] open_from;
  logic [CTX_INDEX_W-1:0] burst_ctx;
  logic [CARRIER_INDEX_W-1:0] burst_carrier;
  logic [CARRIER_INDEX_W-1:0] pick_index;
  logic [CTX_INDEX_W-1:0] load_index;

  assign params_write.window_start = i_burst.window_start;
  assign params_write.sample_count = i_burst.sample_count;
  assign params_write.rate_k = i_burst.rate_k;
  assign params_write.gen = i_burst.gen;
  assign entry_write.ctx = i_burst.ctx;
  assign entry_write.order = i_burst.seq_number[ORDER_W-1:0];
  assign burst_ctx = CTX_INDEX_W'(i_burst.ctx);
  assign burst_carrier = CARRIER_INDEX_W'(i_burst.carrier);
  assign pick_index = CARRIER_INDEX_W'(pick_carrier);

  pbd_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH($bits(burst_params_t))
  ) u_params (
      .i_clk          (i_clk),
      .i_write        (i_burst_valid),
      .i_write_address(burst_ctx),
      .i_write_data   (params_write),
      .i_read         (load_state_r == LOAD_CHECK),
      .i_read_address (CTX_INDEX_W'(entry_read.ctx)),
      .o_read_data    (params_read)
  );

  // Queue entries are not linked through the context, so a context that is reused while an
  // old entry of it still waits leaves every queue intact.
  pbd_ram_1r1w #(
      .DEPTH(CARRIERS * CONTEXTS),
      .WIDTH($bits(waiting_t))
  ) u_waiting (
      .i_clk          (i_clk),
      .i_write        (i_burst_valid),
      .i_write_address({burst_carrier, CTX_INDEX_W'(tail_r[burst_carrier])}),
      .i_write_data   (entry_write),
      .i_read         (pick_valid),
      .i_read_address ({pick_index, CTX_INDEX_W'(head_r[pick_index])}),
      .o_read_data    (entry_read)
  );

  // Pick a carrier with a waiting burst and a free slot
  always_comb begin
    pick_valid   = 1'b0;
    pick_carrier = '0;
    pick_slot    = '0;
    if (load_state_r == LOAD_IDLE) begin
      for (int c = CARRIERS - 1; c >= 0; c--) begin
        if (pending_r[c] != '0 && (!slot_valid_r[c][0] || !slot_valid_r[c][1])) begin
          pick_valid   = 1'b1;
          pick_carrier = carrier_t'(c);
          pick_slot    = slot_valid_r[c][0] ? SLOT_W'(1) : SLOT_W'(0);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_state_r <= LOAD_IDLE;
    end else begin
      case (load_state_r)
        LOAD_IDLE:  if (pick_valid) load_state_r <= LOAD_ENTRY;
        LOAD_ENTRY: load_state_r <= LOAD_CHECK;
        LOAD_CHECK: load_state_r <= LOAD_WAIT;
        LOAD_WAIT:  load_state_r <= LOAD_WRITE;
        default:    load_state_r <= LOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_valid) begin
      load_carrier_r <= pick_carrier;
      load_slot_r    <= pick_slot;
    end
    if (load_state_r == LOAD_CHECK) begin
      load_ctx_r   <= entry_read.ctx;
      load_order_r <= entry_read.order;
    end
  end

  // Start open-word writes 136 samples before the end of a slow window, never for a fast one
  always_comb begin
    if (params_read.rate_k < 3'(OPEN_WORD_MIN_K)) begin
      open_from = '1;
    end else if (params_read.sample_count > 16'(OPEN_WORD_SAMPLES)) begin
      open_from = params_read.sample_count - 16'(OPEN_WORD_SAMPLES);
    end else begin
      open_from = '0;
    end
  end

  // Load only the burst that the entry was written for, if it still waits
  assign load_index = CTX_INDEX_W'(load_ctx_r);

  assign load_live = load_state_r == LOAD_WRITE && waiting_r[load_index] &&
      waiting_carrier_r[load_index] == load_carrier_r &&
      waiting_order_r[load_index] == load_order_r &&
      !(i_end_valid[0] && i_end_ctx[0] == load_ctx_r) &&
      !(i_end_valid[1] && i_end_ctx[1] == load_ctx_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int x = 0; x < CONTEXTS; x++) begin
        waiting_r[x] <= 1'b0;
      end
    end else begin
      if (load_live) begin
        waiting_r[load_index] <= 1'b0;
      end
      for (int e = 0; e < 2; e++) begin
        if (i_end_valid[e]) begin
          waiting_r[CTX_INDEX_W'(i_end_ctx[e])] <= 1'b0;
        end
      end
      if (i_burst_valid) begin
        waiting_r[burst_ctx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_burst_valid) begin
      waiting_carrier_r[burst_ctx] <= i_burst.carrier;
      waiting_order_r[burst_ctx]   <= i_burst.seq_number[ORDER_W-1:0];
    end
  end

  // Append accepted bursts and pop picked ones
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        pending_r[c] <= '0;
        head_r[c]    <= '0;
        tail_r[c]    <= '0;
      end
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        logic push;
        logic pop;
        push = i_burst_valid && i_burst.carrier == carrier_t'(c);
        pop  = pick_valid && pick_carrier == carrier_t'(c);
        pending_r[c] <= pending_r[c] + PENDING_W'(push) - PENDING_W'(pop);
        if (push) begin
          tail_r[c] <= tail_r[c] + 1'b1;
        end
        if (pop) begin
          head_r[c] <= head_r[c] + 1'b1;
        end
      end
    end
  end

  // Input stage and credit
  logic accept;
  logic ready_r;
  logic g0_valid_r;
  stamped_sample_t g0_sample_r;
  logic [QUEUE_COUNT_W-1:0] queue_count[SLOTS];

  assign accept = i_sample_valid && ready_r;
  assign o_sample_ready = ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g0_valid_r <= 1'b0;
      ready_r    <= 1'b0;
    end else begin
      g0_valid_r <= accept;
      ready_r    <= (queue_count[0] <= QUEUE_COUNT_W'(WORD_QUEUE_DEPTH - 6)) &&
          (queue_count[1] <= QUEUE_COUNT_W'(WORD_QUEUE_DEPTH - 6));
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      g0_sample_r <= i_sample;
    end
  end

  // Measure the stamp against both slots of the carrier
  logic [CARRIER_INDEX_W-1:0] g0_carrier;

  assign g0_carrier = CARRIER_INDEX_W'(g0_sample_r.carrier);

  logic g1_valid_r;
  carrier_t g1_carrier_r;
  sample_t g1_data_r;
  logic g1_slot_valid_r[SLOTS];
  ctx_t g1_ctx_r[SLOTS];
  logic [2:0] g1_k_r[SLOTS];
  logic [15:0] g1_last_r[SLOTS];
  logic [15:0] g1_open_from_r[SLOTS];
  gen_t g1_gen_r[SLOTS];
  stime_t g1_delta_r[SLOTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g1_valid_r <= 1'b0;
    end else begin
      g1_valid_r <= g0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    g1_carrier_r <= g0_sample_r.carrier;
    g1_data_r    <= g0_sample_r.sample;
    for (int j = 0; j < SLOTS; j++) begin
      g1_slot_valid_r[j] <= slot_valid_r[g0_carrier][j];
      g1_ctx_r[j] <= slot_ctx_r[g0_carrier][j];
      g1_k_r[j] <= slot_k_r[g0_carrier][j];
      g1_last_r[j] <= slot_last_r[g0_carrier][j];
      g1_open_from_r[j] <= slot_open_from_r[g0_carrier][j];
      g1_gen_r[j] <= slot_gen_r[g0_carrier][j];
      g1_delta_r[j] <= g0_sample_r.stamp - slot_start_r[g0_carrier][j];
    end
  end

  // Convert to a burst sample index
  logic g2_valid_r;
  carrier_t g2_carrier_r;
  sample_t g2_data_r;
  logic g2_hit_r[SLOTS];
  logic g2_passed_r[SLOTS];
  logic g2_is_last_r[SLOTS];
  logic g2_open_r[SLOTS];
  ctx_t g2_ctx_r[SLOTS];
  gen_t g2_gen_r[SLOTS];
  logic [15:0] g2_index_r[SLOTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g2_valid_r <= 1'b0;
    end else begin
      g2_valid_r <= g1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    g2_carrier_r <= g1_carrier_r;
    g2_data_r    <= g1_data_r;
    for (int j = 0; j < SLOTS; j++) begin
      stime_t shifted;
      logic   in_window;
      shifted = g1_delta_r[j] >> g1_k_r[j];
      in_window = !g1_delta_r[j][STIME_W-1] && shifted[STIME_W-1:16] == '0 &&
          shifted[15:0] <= g1_last_r[j];
      g2_hit_r[j]     <= g1_slot_valid_r[j] && in_window;
      g2_passed_r[j]  <= g1_slot_valid_r[j] && !g1_delta_r[j][STIME_W-1] && !in_window;
      g2_is_last_r[j] <= shifted[15:0] == g1_last_r[j];
      g2_open_r[j]    <= shifted[15:0] >= g1_open_from_r[j];
      g2_ctx_r[j]     <= g1_ctx_r[j];
      g2_gen_r[j]     <= g1_gen_r[j];
      g2_index_r[j]   <= shifted[15:0];
    end
  end

  // Gather four samples into a word
  logic [CARRIER_INDEX_W-1:0] g2_carrier;

  assign g2_carrier = CARRIER_INDEX_W'(g2_carrier_r);

  logic live[SLOTS];
  logic emit[SLOTS];
  logic emit_open[SLOTS];
  logic [POSITION_W-1:0] position[SLOTS];
  pool_word_t word[SLOTS];
  logic queue_ready[SLOTS];

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      live[j] = g2_valid_r && slot_valid_r[g2_carrier][j] &&
          slot_ctx_r[g2_carrier][j] == g2_ctx_r[j] && slot_gen_r[g2_carrier][j] == g2_gen_r[j];
      position[j] = g2_index_r[j][1:0];
      emit[j] = live[j] && g2_hit_r[j] && (position[j] == 2'd3 || g2_is_last_r[j]);
      emit_open[j] = live[j] && g2_hit_r[j] && g2_open_r[j] && !emit[j];
      word[j].ctx = g2_ctx_r[j];
      word[j].gen = g2_gen_r[j];
      word[j].word = g2_index_r[j][15:2];
      word[j].position = position[j];
      word[j].last = g2_is_last_r[j];
      for (int p = 0; p < SAMPLES_PER_WORD; p++) begin
        if (p < int'(position[j])) begin
          word[j].data[p*2*SAMPLE_W+:2*SAMPLE_W] = slot_partial_r[g2_carrier][j][p];
        end else if (p == int'(position[j])) begin
          word[j].data[p*2*SAMPLE_W+:2*SAMPLE_W] = g2_data_r;
        end else begin
          word[j].data[p*2*SAMPLE_W+:2*SAMPLE_W] = '0;
        end
      end
    end
  end

  // Load, end and advance the slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        for (int j = 0; j < SLOTS; j++) begin
          slot_valid_r[c][j] <= 1'b0;
        end
      end
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        for (int j = 0; j < SLOTS; j++) begin
          if (load_live && load_carrier_r == carrier_t'(c) && load_slot_r == SLOT_W'(j)) begin
            slot_valid_r[c][j] <= 1'b1;
          end else if ((i_end_valid[0] && slot_ctx_r[c][j] == i_end_ctx[0]) ||
                       (i_end_valid[1] && slot_ctx_r[c][j] == i_end_ctx[1])) begin
            slot_valid_r[c][j] <= 1'b0;
          end else if (g2_carrier_r == carrier_t'(c) && live[j] &&
                       ((g2_hit_r[j] && g2_is_last_r[j]) || g2_passed_r[j])) begin
            slot_valid_r[c][j] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CARRIERS; c++) begin
      for (int j = 0; j < SLOTS; j++) begin
        if (load_live && load_carrier_r == carrier_t'(c) && load_slot_r == SLOT_W'(j)) begin
          slot_ctx_r[c][j]       <= load_ctx_r;
          slot_gen_r[c][j]       <= params_read.gen;
          slot_start_r[c][j]     <= params_read.window_start;
          slot_last_r[c][j]      <= params_read.sample_count - 1'b1;
          slot_k_r[c][j]         <= params_read.rate_k;
          slot_open_from_r[c][j] <= open_from;
          for (int p = 0; p < SAMPLES_PER_WORD - 1; p++) begin
            slot_partial_r[c][j][p] <= '0;
          end
        end else if (g2_carrier_r == carrier_t'(c) && live[j] && g2_hit_r[j]) begin
          for (int p = 0; p < SAMPLES_PER_WORD - 1; p++) begin
            if (emit[j]) begin
              slot_partial_r[c][j][p] <= '0;
            end else if (int'(position[j]) == p) begin
              slot_partial_r[c][j][p] <= g2_data_r;
            end
          end
        end
      end
    end
  end

  // Queue gathered words, one queue per slot
  for (genvar j = 0; j < SLOTS; j++) begin : g_queue
    pbd_fifo #(
        .WIDTH($bits(pool_word_t)),
        .DEPTH(WORD_QUEUE_DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(1'b0),
        .i_valid(emit[j]),
        .o_ready(queue_ready[j]),
        .i_data (word[j]),
        .o_valid(o_word_valid[j]),
        .i_ready(i_word_ready[j]),
        .o_data (o_word[j]),
        .o_count(queue_count[j])
    );
  end

  // Queue open words apart from the closing words
  // The two windows of a carrier never write open words together, so slot 0 wins only in a
  // plan that breaks the time plan rules, and the assertion below reports it.
  logic open_push;
  logic open_room;
  pool_word_t open_word;
  logic [$clog2(OPEN_QUEUE_DEPTH+1)-1:0] open_count;

  assign open_push = (emit_open[0] || emit_open[1]) && open_room;
  assign open_word = emit_open[0] ? word[0] : word[1];

  pbd_fifo #(
      .WIDTH($bits(pool_word_t)),
      .DEPTH(OPEN_QUEUE_DEPTH)
  ) u_open_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(open_push),
      .o_ready(open_room),
      .i_data (open_word),
      .o_valid(o_open_valid),
      .i_ready(i_open_ready),
      .o_data (o_open),
      .o_count(open_count)
  );

  assign o_open_busy = open_count != '0;

  // Samples in the compare stages are left out of busy. Once every slot has closed they belong
  // to no burst, and the input never stops while the carriers run.
  assign o_busy = (load_state_r != LOAD_IDLE) || (queue_count[0] != '0) || (queue_count[1] != '0);

`ifndef SYNTHESIS
  for (genvar j = 0; j < SLOTS; j++) begin : g_check
    a_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) emit[j] |-> queue_ready[j]);
  end

  a_one_open_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(emit_open[0] && emit_open[1]));

  // A burst loaded after its first sample passed would lose samples without notice
  stime_t last_stamp_r[CARRIERS];
  logic seen_stamp_r[CARRIERS];
  stime_t newest_stamp;
  logic newest_seen;
  logic [CARRIER_INDEX_W-1:0] load_carrier;

  assign load_carrier = CARRIER_INDEX_W'(load_carrier_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CARRIERS; c++) seen_stamp_r[c] <= 1'b0;
    end else if (g0_valid_r) begin
      last_stamp_r[g0_carrier] <= g0_sample_r.stamp;
      seen_stamp_r[g0_carrier] <= 1'b1;
    end
  end

  // Count the sample in the input stage as passed, because it reads the slots before the load
  always_comb begin
    newest_seen  = seen_stamp_r[load_carrier];
    newest_stamp = last_stamp_r[load_carrier];
    if (g0_valid_r && g0_sample_r.carrier == load_carrier_r) begin
      newest_seen  = 1'b1;
      newest_stamp = g0_sample_r.stamp;
    end
  end

  a_loaded_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_live && newest_seen |-> $signed(
      params_read.window_start - newest_stamp
  ) > 0)
  else $error("pbd_pool_gather: ctx %0d loaded after its window started", load_ctx_r);

  a_sample_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sample_valid && !ready_r |=> i_sample_valid && $stable(
      i_sample
  ))
  else $error("pbd_pool_gather: sample withdrawn or changed before acceptance");

  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_burst_valid |-> 32'(pending_r[burst_carrier]) < CONTEXTS);

  // Slots are loaded only for a waiting burst, with the generation it was accepted with
  gen_t generation_r[CONTEXTS];

  always_ff @(posedge i_clk) begin
    if (i_burst_valid) generation_r[burst_ctx] <= i_burst.gen;
  end

  a_slot_for_waiting_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_live |-> params_read.gen == generation_r[load_index]);

  a_slot_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_live |=> !waiting_r[$past(
      load_index
  )] || $past(
      i_burst_valid && i_burst.ctx == load_ctx_r
  ));

`endif

endmodule
