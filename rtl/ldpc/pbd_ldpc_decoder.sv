// Layered min-sum decoder core

module pbd_ldpc_decoder
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
#(
    parameter  int LANES      = pbd_pkg::LANES,
    parameter  int SLOTS      = STATE_SLOTS,
    parameter  int CHUNKS     = CHECK_CHUNKS,
    localparam int SLOT_W     = $clog2(SLOTS),
    localparam int QBUF_DEPTH = SLOTS * SLOT_WORDS
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_start,
    input  logic [    ZC_W-1:0] i_zc,
    input  logic [   ILS_W-1:0] i_ils,
    input  logic [  ROWS_W-1:0] i_rows,
    input  logic [  ITER_W-1:0] i_iteration_limit,
    input  logic                i_early_stop,
    input  logic [   LANES-1:0] i_lane_mask,
    input  logic                i_go,
    input  logic                i_load_write_next,
    input  logic [COLUMN_W-1:0] i_load_column_next,
    input  app_t [   LANES-1:0] i_load_word,
    input  logic                i_hard_request,
    input  logic [COLUMN_W-1:0] i_hard_column,
    output logic                o_done,
    output logic [  ITER_W-1:0] o_iterations,
    output logic                o_converged,
    output logic                o_hard_valid,
    output logic [COLUMN_W-1:0] o_hard_column,
    output logic [   LANES-1:0] o_hard_bits
);

  // Words of every lane
  typedef app_t [LANES-1:0] app_word_t;
  typedef check_state_t [LANES-1:0] check_word_t;

  // Q buffer word, holding Q and the hard decision before the update
  typedef struct packed {
    logic [LANES-1:0] hard;
    app_word_t q;
  } qbuf_word_t;

  // Pipeline position of a circulant
  typedef struct packed {
    logic                  hard;
    logic [COLUMN_W-1:0]   column;
    logic [ROWS_W-1:0]     row;
    logic [POSITION_W-1:0] position;
    logic                  first;
    logic                  last;
    logic [ITER_W-1:0]     iteration;
    logic [SLOT_W-1:0]     slot;
  } stage_t;

  // Write-back position of a circulant
  typedef struct packed {
    logic [COLUMN_W-1:0] column;
    logic [SHIFT_W-1:0]  shift;
    logic [ITER_W-1:0]   iteration;
    logic                iteration_end;
  } writeback_t;

  localparam int FORWARD_RAM = 0;
  localparam int FORWARD_WRITE = 1;
  localparam int FORWARD_WRITE_1 = 2;
  localparam int FORWARD_WRITE_2 = 3;

  logic decoding_r;
  logic go_r;
  logic go_next;
  logic halt;
  logic halt_next;

  // Schedule head and issue
  logic head_valid;
  entry_t head;
  logic issue;
  logic hard_issue;
  logic [SLOT_W-1:0] head_slot;
  logic [COLUMN_W-1:0] read_column;
  logic [BG2_COLUMNS-1:0] pending_r;
  logic [BG2_COLUMNS-1:0][SHIFT_W-1:0] domain_r;
  logic [BG2_COLUMNS-1:0][SHIFT_W-1:0] written_domain_r;

  // State slots
  logic [SLOTS-1:0] slot_busy_r;
  logic [SLOTS-1:0] slot_ready_r;
  logic [SLOT_W-1:0] alloc_slot_r;
  logic [SLOT_W-1:0] issue_slot_r;
  logic [SLOTS-1:0][POSITION_W-1:0] slot_degree_r;
  logic [SLOTS-1:0][ROWS_W-1:0] slot_row_r;
  logic [SLOTS-1:0] slot_iteration_last_r;
  logic [SLOTS-1:0][ITER_W-1:0] slot_iteration_r;
  logic [SLOTS-1:0][MAX_DEGREE-1:0][POSITION_W-1:0] slot_order_r;
  logic [SLOTS-1:0][MAX_DEGREE-1:0][COLUMN_W-1:0] slot_column_r;
  logic [SLOTS-1:0][MAX_DEGREE-1:0][SHIFT_W-1:0] slot_shift_r;
  // Slot states are registers because the write-back reads a slot in the cycle after its load
  check_word_t [SLOTS-1:0] slot_state_r;

  // Read pipeline
  logic [5:1] valid_r;
  stage_t stage_r[5:1];
  logic signed [SHIFT_W:0] running_difference;
  logic signed [SHIFT_W:0] readout_difference;
  logic signed [SHIFT_W:0] difference_r;
  rotation_t rotation;
  logic [SHIFT_W-1:0] delta_r;
  logic [ZC_W-1:0] boundary_r;
  logic [1:0] forward_select_r;
  app_word_t app_read_data;
  app_word_t shifter_input;
  app_word_t shifted;
  check_word_t check_read_data;
  check_word_t held_state_r;
  logic [LANES-1:0] parity_r;
  app_word_t q;
  logic [LANES-1:0] hard_before;
  check_word_t final_state;

  // Check memory write
  logic check_write_r;
  logic [SLOT_W-1:0] check_write_slot_r;
  check_word_t check_write_data;

  // Write-back pipeline
  logic [SLOT_W-1:0] p2_slot_r;
  logic [POSITION_W-1:0] p2_step_r;
  logic p2_gap_r;
  logic p2_fire;
  logic p2_row_final;
  logic [SLOTS-1:0][MAX_DEGREE-1:0] q_written_r;
  logic [POSITION_W-1:0] p2_position_r;
  logic [POSITION_W-1:0] p2_shift_position_r;
  logic [POSITION_W-1:0] p2_column_position_r;
  logic [SLOT_W-1:0] p2_shift_slot_r;
  logic [SLOT_W-1:0] p2_column_slot_r;
  logic [POSITION_W-1:0] p2_position_nxt;
  logic [COLUMN_W-1:0] p2_column;
  logic p2_written;
  logic p2_layer_end;
  logic select_valid_r;
  writeback_t select_r;
  logic [SLOT_W-1:0] select_slot_r;
  logic [POSITION_W-1:0] select_position_r;
  logic [SLOT_W-1:0] add_slot_r;
  logic [POSITION_W-1:0] add_position_r;
  logic add_valid_r;
  writeback_t add_r;
  qbuf_word_t qbuf_read_data;
  logic qbuf_write_r;
  logic [SLOT_W+POSITION_W-1:0] qbuf_write_address_r;
  logic qbuf_read_r;
  logic [SLOT_W-1:0] qbuf_read_slot_r;
  logic wb_valid_r;
  writeback_t wb_r;
  app_word_t wb_word;
  logic [LANES-1:0] wb_flip;
  logic wb_1_valid_r;
  logic [COLUMN_W-1:0] wb_1_column_r;
  app_word_t wb_1_word_r;
  app_word_t wb_2_word_r;

  // APP memory ports
  logic load_write_r;
  logic [COLUMN_W-1:0] load_column_r;
  logic app_write;
  logic [COLUMN_W-1:0] app_write_column;
  logic app_write_next;
  logic [COLUMN_W-1:0] app_write_column_next;
  app_word_t app_write_data;
  logic [LANES-1:0] app_write_hard;

  // Verdict
  logic verdict_valid;
  logic verdict_converged;
  logic [ITER_W-1:0] verdict_iteration;
  logic verdict_valid_next;
  logic verdict_converged_next;
  logic [ITER_W-1:0] verdict_iteration_next;
  logic check_done_next;

  // Scale both minima of every lane
  function automatic check_word_t scale_state(input check_word_t state);
    check_word_t scaled;
    for (int lane = 0; lane < LANES; lane++) begin
      scaled[lane] = state[lane];
      scaled[lane].min1 = scale_magnitude(state[lane].min1);
      scaled[lane].min2 = scale_magnitude(state[lane].min2);
    end
    return scaled;
  endfunction

  // Hold the run state
  assign go_next = !halt && (go_r || i_go);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decoding_r <= 1'b0;
    end else if (halt) begin
      decoding_r <= 1'b0;
    end else if (i_start) begin
      decoding_r <= 1'b1;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_r <= 1'b0;
    end else begin
      go_r <= go_next;
    end
  end

  // A decode that ends its last iteration unsettled may still have reached a codeword, so
  // the parity of its final hard decisions is checked then, four circulants a cycle.
  logic verdict_last;
  logic check_begin;
  logic check_record;
  logic check_done;
  logic check_pass;

  assign verdict_last = verdict_valid && (verdict_iteration + 1'b1 == i_iteration_limit);
  assign check_begin = verdict_last && !verdict_converged;
  assign check_record = issue && (head.iteration + 1'b1 == i_iteration_limit);

  assign halt = check_done
             || (verdict_valid && verdict_converged && (i_early_stop || verdict_last));

  // Predict the halt of the next cycle from the values the verdict and check registers take
  assign halt_next = check_done_next
                  || (verdict_valid_next && verdict_converged_next
                      && (i_early_stop || (verdict_iteration_next + 1'b1 == i_iteration_limit)));

  pbd_ldpc_schedule u_schedule (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_flush          (halt),
      .i_rows           (i_rows),
      .i_ils            (i_ils),
      .i_zc             (i_zc),
      .i_iteration_limit(i_iteration_limit),
      .i_take           (issue),
      .o_head_valid     (head_valid),
      .o_head           (head)
  );

  // Issue a circulant when its column has no write-back outstanding
  assign head_slot = head.first ? alloc_slot_r : issue_slot_r;
  assign issue = decoding_r && go_r && head_valid && !pending_r[head.column]
              && !(head.first && slot_busy_r[alloc_slot_r]);
  assign hard_issue = !decoding_r && i_hard_request;
  assign read_column = decoding_r ? head.column : i_hard_column;

  // Track the shift each column is stored in. Circulants issued after the final
  // verdict are dropped, so the read-out goes back to the shifts actually written.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int column = 0; column < BG2_COLUMNS; column++) begin
        domain_r[column] <= '0;
        written_domain_r[column] <= '0;
      end
    end else begin
      if (halt) begin
        domain_r <= written_domain_r;
      end else if (issue) begin
        domain_r[head.column] <= head.shift;
      end
      if (app_write && go_r) begin
        written_domain_r[wb_r.column] <= wb_r.shift;
      end
    end
  end

  // Track column hazards
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || halt || i_start) begin
      pending_r <= '0;
    end else begin
      if (p2_fire) begin
        pending_r[p2_column] <= 1'b0;
      end
      if (issue) begin
        pending_r[head.column] <= 1'b1;
      end
    end
  end

  // Allocate and free state slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || halt || i_start) begin
      slot_busy_r  <= '0;
      slot_ready_r <= '0;
      alloc_slot_r <= '0;
      issue_slot_r <= '0;
    end else begin
      if (issue && head.first) begin
        slot_busy_r[alloc_slot_r] <= 1'b1;
        alloc_slot_r <= alloc_slot_r + 1'b1;
        issue_slot_r <= alloc_slot_r;
      end
      if (valid_r[5] && stage_r[5].last) begin
        slot_ready_r[stage_r[5].slot] <= 1'b1;
      end
      if (p2_fire && p2_layer_end) begin
        slot_busy_r[p2_slot_r]  <= 1'b0;
        slot_ready_r[p2_slot_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      slot_order_r[head_slot][head.position]  <= head.writeback;
      slot_column_r[head_slot][head.position] <= head.column;
      slot_shift_r[head_slot][head.position]  <= head.shift;
      if (head.first) begin
        slot_degree_r[head_slot] <= head.degree;
        slot_row_r[head_slot] <= head.row;
        slot_iteration_r[head_slot] <= head.iteration;
        slot_iteration_last_r[head_slot] <= 1'b0;
      end
      if (head.iteration_last) begin
        slot_iteration_last_r[head_slot] <= 1'b1;
      end
    end
    if (valid_r[5] && stage_r[5].last) begin
      slot_state_r[stage_r[5].slot] <= scale_state(final_state);
    end
  end

  // Move circulants down the read pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || halt) begin
      valid_r <= '0;
    end else begin
      valid_r[1] <= issue || hard_issue;
      valid_r[2] <= valid_r[1];
      valid_r[3] <= valid_r[2];
      valid_r[4] <= valid_r[3];
      valid_r[5] <= valid_r[4] && !stage_r[4].hard;
    end
  end

  always_ff @(posedge i_clk) begin
    stage_r[1].hard <= !decoding_r;
    stage_r[1].column <= read_column;
    stage_r[1].row <= head.row;
    stage_r[1].position <= head.position;
    stage_r[1].first <= head.first;
    stage_r[1].last <= head.last;
    stage_r[1].iteration <= head.iteration;
    stage_r[1].slot <= head_slot;
    for (int stage = 2; stage <= 5; stage++) begin
      stage_r[stage] <= stage_r[stage-1];
    end
  end

  // Work out the rotation from the stored word's shift to the layer's shift
  // Look up both candidate columns before the running or read-out choice, so that
  // the choice is the last gate in front of the register
  assign running_difference = $signed({1'b0, head.shift}) - $signed({1'b0, domain_r[head.column]});
  assign readout_difference = -$signed({1'b0, domain_r[i_hard_column]});

  always_ff @(posedge i_clk) begin
    difference_r <= decoding_r ? running_difference : readout_difference;
  end

  assign rotation = shift_rotation(difference_r, i_zc);

  always_ff @(posedge i_clk) begin
    delta_r <= rotation.delta;
    boundary_r <= rotation.boundary;
  end

  // Pick the forwarded word for writes the RAM read has missed. The word being
  // added now is written two cycles after this read was issued.
  always_ff @(posedge i_clk) begin
    if (add_valid_r && (add_r.column == stage_r[1].column)) begin
      forward_select_r <= 2'(FORWARD_WRITE);
    end else if (wb_valid_r && (wb_r.column == stage_r[1].column)) begin
      forward_select_r <= 2'(FORWARD_WRITE_1);
    end else if (wb_1_valid_r && (wb_1_column_r == stage_r[1].column)) begin
      forward_select_r <= 2'(FORWARD_WRITE_2);
    end else begin
      forward_select_r <= 2'(FORWARD_RAM);
    end
  end

  always_comb begin
    case (forward_select_r)
      2'(FORWARD_WRITE): shifter_input = wb_word;
      2'(FORWARD_WRITE_1): shifter_input = wb_1_word_r;
      2'(FORWARD_WRITE_2): shifter_input = wb_2_word_r;
      default: shifter_input = app_read_data;
    endcase
  end

  // The APP memory is split into groups of three tiles, and each group registers its own
  // copy of the write enable and column from the values of the next cycle, because one
  // gate cannot drive the write pins of every tile within the clock. The copies are kept
  // apart in synthesis. An engine of fewer than 24 lanes has one group.
  localparam int APP_GROUP_LANES = (LANES < 24) ? LANES : 24;
  localparam int APP_GROUPS = LANES / APP_GROUP_LANES;
  localparam int APP_GROUP_W = APP_GROUP_LANES * APP_W;

  // Reject lanes that no group would cover
  if (LANES % APP_GROUP_LANES != 0) begin : g_lanes_not_grouped
    $error("pbd_ldpc_decoder: LANES (%0d) must be a multiple of %0d", LANES, APP_GROUP_LANES);
  end

  logic [$bits(app_word_t)-1:0] app_write_bits;
  logic [$bits(app_word_t)-1:0] app_read_bits;

  assign app_write_bits = app_write_data;
  assign app_read_data  = app_read_bits;

  for (genvar group = 0; group < APP_GROUPS; group++) begin : g_app_group
    logic write_r;
    logic [COLUMN_W-1:0] write_column_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_r <= 1'b0;
      end else begin
        write_r <= app_write_next;
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      write_column_r <= app_write_column_next;
    end

    pbd_ram_1r1w #(
        .DEPTH       (BG2_COLUMNS),
        .WIDTH       (APP_GROUP_W),
        .READ_LATENCY(2),
        .FORCE_MACROS(1'b1)
    ) u_app_memory (
        .i_clk          (i_clk),
        .i_write        (write_r),
        .i_write_address(write_column_r),
        .i_write_data   (app_write_bits[group*APP_GROUP_W+:APP_GROUP_W]),
        .i_read         (issue || hard_issue),
        .i_read_address (read_column),
        .o_read_data    (app_read_bits[group*APP_GROUP_W+:APP_GROUP_W])
    );
  end

  pbd_ldpc_shifter #(
      .LANES(LANES)
  ) u_shifter (
      .i_clk      (i_clk),
      .i_data     (shifter_input),
      .i_shift    (delta_r),
      .i_boundary (boundary_r),
      .i_lane_mask(i_lane_mask),
      .o_data     (shifted)
  );

  // Read the row's old check messages with its first circulant and hold them for the
  // row, loading one stage ahead of the subtraction to keep the mux off that stage.
  // The memory is split into groups of six tiles, and each group has its own copy of
  // the enables and addresses, registered from the issue stage, because one net
  // cannot drive every tile within the clock. The copies are kept apart in synthesis.
  localparam int CHECK_W = $bits(check_word_t);
  localparam int CHECK_GROUP_W = 384;
  localparam int CHECK_GROUPS = (CHECK_W + CHECK_GROUP_W - 1) / CHECK_GROUP_W;

  logic [CHECK_W-1:0] check_write_bits;
  logic [CHECK_W-1:0] check_read_bits;

  assign check_write_bits = check_write_data;
  assign check_read_data  = check_read_bits;

  for (genvar group = 0; group < CHECK_GROUPS; group++) begin : g_check_group
    localparam int LOW = group * CHECK_GROUP_W;
    localparam int WIDTH = (CHECK_W - LOW < CHECK_GROUP_W) ? CHECK_W - LOW : CHECK_GROUP_W;

    logic read_r;
    logic [ROWS_W-1:0] read_row_r;
    logic write_r;
    logic [ROWS_W-1:0] write_row_r;

    // Copy the read request of the issue stage
    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || halt) begin
        read_r <= 1'b0;
      end else begin
        read_r <= issue && head.first;
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      read_row_r <= head.row;
    end

    // Copy the write request of the last read stage
    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || halt) begin
        write_r <= 1'b0;
      end else begin
        write_r <= valid_r[5] && stage_r[5].last;
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      write_row_r <= slot_row_r[stage_r[5].slot];
    end

    pbd_ram_1r1w #(
        .DEPTH       (BG2_ROWS),
        .WIDTH       (WIDTH),
        .READ_LATENCY(2),
        .FORCE_MACROS(1'b1)
    ) u_check_memory (
        .i_clk          (i_clk),
        .i_write        (write_r),
        .i_write_address(write_row_r),
        .i_write_data   (check_write_bits[LOW+:WIDTH]),
        .i_read         (read_r),
        .i_read_address (read_row_r),
        .o_read_data    (check_read_bits[LOW+:WIDTH])
    );

  end

  always_ff @(posedge i_clk) begin
    if (valid_r[3] && stage_r[3].first) begin
      held_state_r <= check_read_data;
    end
  end

  // Subtract the old message and keep the row's parity
  pbd_ldpc_subtract #(
      .LANES(LANES)
  ) u_subtract (
      .i_clk            (i_clk),
      .i_app            (shifted),
      .i_state          (held_state_r),
      .i_position       (stage_r[4].position),
      .i_first_iteration(stage_r[4].iteration == '0),
      .o_q              (q),
      .o_hard           (hard_before)
  );

  always_ff @(posedge i_clk) begin
    if (valid_r[4] && !stage_r[4].hard) begin
      for (int lane = 0; lane < LANES; lane++) begin
        parity_r[lane] <= (stage_r[4].first ? 1'b0 : parity_r[lane]) ^ shifted[lane][APP_W-1];
      end
    end
  end

  // Hand out hard decisions in the output phase
  assign o_hard_valid  = valid_r[4] && stage_r[4].hard;
  assign o_hard_column = stage_r[4].column;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_hard_bits[lane] = shifted[lane][APP_W-1] && i_lane_mask[lane];
    end
  end

  // Find the two minima and keep Q until the row's messages are known
  pbd_ldpc_cnu #(
      .LANES(LANES)
  ) u_cnu (
      .i_clk     (i_clk),
      .i_valid   (valid_r[5]),
      .i_first   (stage_r[5].first),
      .i_position(stage_r[5].position),
      .i_q       (q),
      .o_final   (final_state)
  );

  // The Q buffer takes its write enable and address from its own copies of the stage 5
  // registers, and it is read in every decoding cycle with its own copy of the write-back
  // slot, so that no pipeline register or write-back decision drives all 27 tiles. Only
  // the words read for a firing write-back are used. The copies are kept apart in synthesis.
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || halt) begin
      qbuf_write_r <= 1'b0;
    end else begin
      qbuf_write_r <= valid_r[4] && !stage_r[4].hard;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    qbuf_write_address_r <= {stage_r[4].slot, stage_r[4].position};
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qbuf_read_r <= 1'b0;
    end else begin
      qbuf_read_r <= go_next;
    end
  end

  pbd_ram_1r1w #(
      .DEPTH       (QBUF_DEPTH),
      .WIDTH       ($bits(qbuf_word_t)),
      .READ_LATENCY(2),
      .FORCE_MACROS(1'b1)
  ) u_q_buffer (
      .i_clk          (i_clk),
      .i_write        (qbuf_write_r),
      .i_write_address(qbuf_write_address_r),
      .i_write_data   ({hard_before, q}),
      .i_read         (qbuf_read_r),
      .i_read_address ({qbuf_read_slot_r, p2_position_r}),
      .o_read_data    (qbuf_read_data)
  );

  // Store the row's new messages, scaled, for the next iteration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || halt) begin
      check_write_r <= 1'b0;
    end else begin
      check_write_r <= valid_r[5] && stage_r[5].last;
    end
  end

  always_ff @(posedge i_clk) begin
    check_write_slot_r <= stage_r[5].slot;
  end

  assign check_write_data = slot_state_r[check_write_slot_r];

  // Start a row's write-back when its last circulant has reached the subtract stage,
  // because the add two cycles later then finds the final minima in the slot. Each Q
  // word is read back only after the cycle it was written in.
  //
  // The write-back position is looked up a cycle ahead for the three possible next steps
  // and registered, so the lookups of column, shift and Q buffer address start from
  // registers. A lookup made a cycle early can miss a slot entry written by the issue in
  // that cycle, but a row's write-back fires only after its last circulant has reached
  // the subtract stage, three cycles after its last entry was written. The position
  // register is copied for each group of lookups because one copy cannot drive them all.
  always_comb begin
    if (!p2_fire) begin
      p2_position_nxt = slot_order_r[p2_slot_r][p2_step_r];
    end else if (p2_layer_end) begin
      p2_position_nxt = slot_order_r[p2_slot_r+1'b1][0];
    end else begin
      p2_position_nxt = slot_order_r[p2_slot_r][p2_step_r+1'b1];
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    p2_position_r <= p2_position_nxt;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    p2_shift_position_r <= p2_position_nxt;
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    p2_column_position_r <= p2_position_nxt;
  end

  assign p2_column = slot_column_r[p2_column_slot_r][p2_column_position_r];
  assign p2_written = q_written_r[p2_column_slot_r][p2_column_position_r];

  assign p2_layer_end = (p2_step_r == slot_degree_r[p2_slot_r] - 1'b1);
  assign p2_row_final = slot_ready_r[p2_slot_r]
                     || (valid_r[5] && stage_r[5].last && (stage_r[5].slot == p2_slot_r))
                     || (valid_r[4] && !stage_r[4].hard && stage_r[4].last
                         && (stage_r[4].slot == p2_slot_r));
  assign p2_fire = slot_busy_r[p2_slot_r] && p2_row_final && p2_written && !p2_gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || halt || i_start) begin
      q_written_r <= '0;
    end else begin
      if (issue && head.first) begin
        q_written_r[alloc_slot_r] <= '0;
      end
      if (valid_r[5]) begin
        q_written_r[stage_r[5].slot][stage_r[5].position] <= 1'b1;
      end
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || halt || i_start) begin
      p2_slot_r <= '0;
      p2_step_r <= '0;
      p2_gap_r  <= 1'b0;
    end else begin
      p2_gap_r <= p2_fire && p2_layer_end && slot_iteration_last_r[p2_slot_r];
      if (p2_fire) begin
        if (p2_layer_end) begin
          p2_step_r <= '0;
          p2_slot_r <= p2_slot_r + 1'b1;
        end else begin
          p2_step_r <= p2_step_r + 1'b1;
        end
      end
    end
  end

  // Copy the write-back slot for the lookups
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || halt || i_start) begin
      p2_shift_slot_r <= '0;
    end else if (p2_fire && p2_layer_end) begin
      p2_shift_slot_r <= p2_slot_r + 1'b1;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || halt || i_start) begin
      p2_column_slot_r <= '0;
    end else if (p2_fire && p2_layer_end) begin
      p2_column_slot_r <= p2_slot_r + 1'b1;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || halt || i_start) begin
      qbuf_read_slot_r <= '0;
    end else if (p2_fire && p2_layer_end) begin
      qbuf_read_slot_r <= p2_slot_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || halt) begin
      select_valid_r <= 1'b0;
      add_valid_r <= 1'b0;
      wb_valid_r <= 1'b0;
      wb_1_valid_r <= 1'b0;
    end else begin
      select_valid_r <= p2_fire;
      add_valid_r <= select_valid_r;
      wb_valid_r <= add_valid_r;
      wb_1_valid_r <= wb_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    select_r.column <= p2_column;
    select_r.shift <= slot_shift_r[p2_shift_slot_r][p2_shift_position_r];
    select_slot_r <= p2_slot_r;
    select_position_r <= p2_position_r;
    select_r.iteration <= slot_iteration_r[p2_slot_r];
    select_r.iteration_end <= p2_layer_end && slot_iteration_last_r[p2_slot_r];
    add_r <= select_r;
    add_slot_r <= select_slot_r;
    add_position_r <= select_position_r;
    wb_r <= add_r;
    wb_1_column_r <= wb_r.column;
    wb_1_word_r <= wb_word;
    wb_2_word_r <= wb_1_word_r;
  end

  pbd_ldpc_update #(
      .LANES(LANES)
  ) u_update (
      .i_clk      (i_clk),
      .i_state    (slot_state_r[add_slot_r]),
      .i_position (add_position_r),
      .i_q        (qbuf_read_data.q),
      .i_hard     (qbuf_read_data.hard),
      .i_lane_mask(i_lane_mask),
      .o_app      (wb_word),
      .o_flip     (wb_flip)
  );

  // Write back, or load the channel LLRs before decoding. The enable and column are
  // also worked out a cycle ahead for the registered copies at the tiles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_write_r <= 1'b0;
    end else begin
      load_write_r <= i_load_write_next;
    end
  end

  always_ff @(posedge i_clk) begin
    load_column_r <= i_load_column_next;
  end

  assign app_write = go_r ? (wb_valid_r && !halt) : load_write_r;
  assign app_write_column = go_r ? wb_r.column : load_column_r;
  assign app_write_data = go_r ? wb_word : i_load_word;

  assign app_write_next = go_next ? (add_valid_r && !halt_next) : i_load_write_next;
  assign app_write_column_next = go_next ? add_r.column : i_load_column_next;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      app_write_hard[lane] = app_write_data[lane][APP_W-1];
    end
  end

  pbd_ldpc_syndrome #(
      .LANES(LANES)
  ) u_syndrome (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_flush                 (halt || i_start),
      .i_lane_mask             (i_lane_mask),
      .i_row_valid             (valid_r[5] && stage_r[5].last),
      .i_row_parity            (parity_r),
      .i_row_odd               (stage_r[5].iteration[0]),
      .i_flip_valid            (wb_valid_r),
      .i_flip                  (wb_flip),
      .i_flip_iteration_end    (wb_r.iteration_end),
      .i_flip_iteration        (wb_r.iteration),
      .o_verdict_valid         (verdict_valid),
      .o_verdict_converged     (verdict_converged),
      .o_verdict_iteration     (verdict_iteration),
      .o_verdict_valid_next    (verdict_valid_next),
      .o_verdict_converged_next(verdict_converged_next),
      .o_verdict_iteration_next(verdict_iteration_next)
  );

  pbd_ldpc_check #(
      .LANES (LANES),
      .CHUNKS(CHUNKS)
  ) u_check (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (halt || i_start),
      .i_zc               (i_zc),
      .i_lane_mask        (i_lane_mask),
      .i_write_next       (app_write_next),
      .i_write_column_next(app_write_column_next),
      .i_write_hard       (app_write_hard),
      .i_domain           (written_domain_r),
      .i_record           (check_record),
      .i_record_column    (head.column),
      .i_record_shift     (head.shift),
      .i_record_position  (head.position),
      .i_record_last      (head.last),
      .i_begin            (check_begin),
      .o_done             (check_done),
      .o_done_next        (check_done_next),
      .o_pass             (check_pass)
  );

  assign o_done = halt;
  assign o_iterations = check_done ? i_iteration_limit : verdict_iteration + 1'b1;
  assign o_converged = check_done ? check_pass : verdict_converged;

`ifndef SYNTHESIS
  // A row's old messages are read only after its previous pass has left its slot, so
  // the check memory write of that pass is done
  logic row_in_flight;

  always_comb begin
    row_in_flight = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_busy_r[slot] && (SLOT_W'(slot) != stage_r[1].slot)
          && (slot_row_r[slot] == stage_r[1].row)) begin
        row_in_flight = 1'b1;
      end
    end
  end

  a_row_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_r[1] && !stage_r[1].hard && stage_r[1].first) |-> !row_in_flight);

  // A read must never be issued while a write-back to its column is outstanding
  // outside the forwarding window.
  a_no_missed_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_r[2] && !stage_r[2].hard)
    |-> !(select_valid_r && select_r.column == stage_r[2].column)
     && !(add_valid_r && add_r.column == stage_r[2].column));

  a_issue_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !pending_r[head.column]);

  a_q_written_before_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (p2_fire && valid_r[5]) |-> ({p2_slot_r, p2_position_r} != {stage_r[5].slot, stage_r[5].position}));

  // The early lookup of the write-back position matches the slot's order when it fires
  a_position_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p2_fire |-> p2_position_r == slot_order_r[p2_slot_r][p2_step_r]
      && p2_shift_position_r == p2_position_r && p2_column_position_r == p2_position_r
      && p2_shift_slot_r == p2_slot_r && p2_column_slot_r == p2_slot_r
      && qbuf_read_r && qbuf_read_slot_r == p2_slot_r);

  // The Q buffer write copies match the stage 5 registers
  a_q_write_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    qbuf_write_r == valid_r[5]
    && (!valid_r[5] || qbuf_write_address_r == {stage_r[5].slot, stage_r[5].position}));

  a_slot_loaded_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (valid_r[5] && stage_r[5].last) |-> slot_busy_r[stage_r[5].slot] && !slot_ready_r[stage_r[5].slot]);

  a_check_read_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (check_write_r && valid_r[1] && !stage_r[1].hard && stage_r[1].first)
    |-> (slot_row_r[check_write_slot_r] != stage_r[1].row));

  a_no_load_while_decoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go_r |-> !load_write_r);

  // The registered write copies at the tiles match the write worked out in the cycle. The
  // halt is predicted exactly from the first cycle after reset, because the reset of at least
  // two cycles has cleared the verdict and check registers that the prediction reads.
  a_halt_predicted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halt == $past(halt_next));

  for (genvar group = 0; group < APP_GROUPS; group++) begin : g_app_copy
    a_write_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_app_group[group].write_r == app_write
      && (!app_write || g_app_group[group].write_column_r == app_write_column));
  end

  a_hard_write_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (&u_check.write_r) == app_write && (|u_check.write_r) == app_write);

  logic hard_columns_match;

  always_comb begin
    hard_columns_match = 1'b1;
    foreach (u_check.write_column_r[port]) begin
      if (u_check.write_column_r[port] != app_write_column) begin
        hard_columns_match = 1'b0;
      end
    end
  end

  a_hard_column_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) app_write |-> hard_columns_match);

  a_no_hard_while_decoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decoding_r |-> !i_hard_request);

  // The final check starts only after an unsettled last iteration and decides the decode
  a_check_after_last_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_begin |-> !head_valid && !issue);

  a_limit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> i_iteration_limit != '0 && 32'(i_iteration_limit) <= MAX_ITERATIONS);

  a_writeback_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p2_fire |-> slot_busy_r[p2_slot_r]);

  // Every tile group sees the same requests as the single memory did
  for (genvar group = 0; group < CHECK_GROUPS; group++) begin : g_check_copy
    a_read_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_check_group[group].read_r == (valid_r[1] && !stage_r[1].hard && stage_r[1].first)
      && (!g_check_group[group].read_r || g_check_group[group].read_row_r == stage_r[1].row));

    a_write_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_check_group[group].write_r == check_write_r
      && (!check_write_r || g_check_group[group].write_row_r == slot_row_r[check_write_slot_r]));
  end
`endif

endmodule
